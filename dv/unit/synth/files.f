rtl/tbx_pkg.sv
rtl/tbx_proto_pkg.sv
rtl/tbx_fft16.sv
rtl/tbx_split_tree.sv
rtl/tbx_csum.sv
rtl/tbx_synth.sv
dv/unit/tb_unit_pkg.sv
dv/unit/tb_watchdog.sv
dv/unit/synth/tb_synth.sv
