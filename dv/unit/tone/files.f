rtl/tbx_pkg.sv
rtl/tbx_count_jump.sv
dv/macros/fakeram_model.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram_256x128.sv
dv/macros/fakeram_32x46.sv
rtl/tbx_ram_sp.sv
rtl/tbx_cordic.sv
rtl/tbx_tone_lane.sv
rtl/tbx_refdelay.sv
rtl/tbx_tone.sv
rtl/tbx_stage.sv
rtl/tbx_table.sv
rtl/tbx_pps.sv
rtl/tbx_time.sv
dv/unit/tb_unit_pkg.sv
dv/unit/tb_watchdog.sv
dv/unit/tone/tb_tone_stage.sv
dv/unit/tone/tb_tone_time.sv
dv/unit/tone/tb_tone.sv
