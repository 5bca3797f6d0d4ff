rtl/tbx_pkg.sv
dv/macros/fakeram_model.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram_256x128.sv
dv/macros/fakeram_32x46.sv
rtl/tbx_ram_sp.sv
rtl/tbx_desc_fifo.sv
rtl/tbx_demod_acc.sv
rtl/tbx_result_buf.sv
rtl/tbx_demod.sv
dv/unit/tb_unit_pkg.sv
dv/unit/tb_watchdog.sv
dv/unit/demod/tb_demod.sv
