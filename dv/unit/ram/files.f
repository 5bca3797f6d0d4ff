rtl/tbx_pkg.sv
dv/macros/fakeram_model.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram_256x128.sv
dv/macros/fakeram_32x46.sv
rtl/tbx_ram_sp.sv
dv/unit/tb_watchdog.sv
dv/unit/ram/tb_ram.sv
