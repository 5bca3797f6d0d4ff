dv/tb/tb_pkg.sv
dv/tb/tb_apb.sv
dv/tb/tb_converter.sv
dv/tb/tb_axis_sink.sv
dv/tb/tb_frame_check.sv
dv/tb/tb_latency.sv
dv/tb/tb_cover.sv
dv/tb/tb_top.sv
