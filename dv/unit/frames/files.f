dv/tb/tb_pkg.sv
dv/tb/tb_axis_sink.sv
dv/tb/tb_frame_check.sv
dv/unit/tb_unit_pkg.sv
dv/unit/tb_watchdog.sv
dv/unit/frames/tb_frames.sv
