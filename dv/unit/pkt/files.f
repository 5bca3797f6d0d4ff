rtl/tbx_pkg.sv
dv/macros/fakeram_model.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram_256x128.sv
dv/macros/fakeram_32x46.sv
rtl/tbx_ram_sp.sv
rtl/tbx_qmon.sv
rtl/tbx_pkt_fifo.sv
rtl/tbx_pkt.sv
dv/unit/tb_unit_pkg.sv
dv/unit/tb_watchdog.sv
dv/unit/pkt/tb_pkt_env.sv
dv/unit/pkt/tb_pkt.sv
