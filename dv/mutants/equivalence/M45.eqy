[gold]
read_slang -D TBX_SMALL gold/rtl/tbx_pkg.sv gold/rtl/tbx_ram_sp.sv gold/rtl/tbx_stage.sv gold/rtl/tbx_sweep.sv gold/rtl/tbx_settings.sv gold/rtl/tbx_mon_regs.sv gold/rtl/tbx_pps_regs.sv gold/rtl/tbx_counters.sv gold/rtl/tbx_table.sv gold/rtl/tbx_change.sv gold/rtl/tbx_main_regs.sv gold/rtl/tbx_track_regs.sv gold/rtl/tbx_regs.sv gold/macros/fakeram_model.sv gold/macros/fakeram_32x46.sv gold/macros/fakeram7_64x256.sv gold/macros/fakeram7_256x256.sv gold/macros/fakeram_256x128.sv gold/macros/fakeram7_2048x39.sv --top tbx_regs
prep -top tbx_regs

[gate]
read_slang -D TBX_SMALL gate/rtl/tbx_pkg.sv gate/rtl/tbx_ram_sp.sv gate/rtl/tbx_stage.sv gate/rtl/tbx_sweep.sv gate/rtl/tbx_settings.sv gate/rtl/tbx_mon_regs.sv gate/rtl/tbx_pps_regs.sv gate/rtl/tbx_counters.sv gate/rtl/tbx_table.sv gate/rtl/tbx_change.sv gate/rtl/tbx_main_regs.sv gate/rtl/tbx_track_regs.sv gate/rtl/tbx_regs.sv gate/macros/fakeram_model.sv gate/macros/fakeram_32x46.sv gate/macros/fakeram7_64x256.sv gate/macros/fakeram7_256x256.sv gate/macros/fakeram_256x128.sv gate/macros/fakeram7_2048x39.sv --top tbx_regs
prep -top tbx_regs

[strategy sat]
use sat
depth 2
