rtl/tbx_pkg.sv
dv/macros/fakeram_model.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram_256x128.sv
dv/macros/fakeram_32x46.sv
rtl/tbx_ram_sp.sv
rtl/tbx_stage.sv
rtl/tbx_step_arm.sv
rtl/tbx_sweep.sv
rtl/tbx_search.sv
rtl/tbx_settings.sv
rtl/tbx_mon_regs.sv
rtl/tbx_pps_regs.sv
rtl/tbx_counters.sv
rtl/tbx_table.sv
rtl/tbx_change.sv
rtl/tbx_main_regs.sv
rtl/tbx_track_regs.sv
rtl/tbx_capture_regs.sv
rtl/tbx_crest_regs.sv
rtl/tbx_regs.sv
rtl/tbx_pps.sv
rtl/tbx_time.sv
dv/unit/tb_watchdog.sv
dv/unit/regs/tb_regs_env.sv
dv/unit/regs/tb_regs.sv
