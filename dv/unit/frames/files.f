dv/tb/tb_pkg.sv
dv/tb/tb_axis_sink.sv
dv/tb/tb_frame_check.sv
dv/unit/frames/tb_frames.sv
