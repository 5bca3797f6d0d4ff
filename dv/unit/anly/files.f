rtl/tbx_pkg.sv
rtl/tbx_count_jump.sv
rtl/tbx_proto_pkg.sv
rtl/tbx_fft16.sv
rtl/tbx_split_tree.sv
rtl/tbx_adcfe.sv
rtl/tbx_anly.sv
dv/unit/tb_unit_pkg.sv
dv/unit/tb_watchdog.sv
dv/unit/anly/tb_anly.sv
