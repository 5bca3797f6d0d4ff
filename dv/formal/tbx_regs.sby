# Register file, 64 tones
# The rejected task is a k-induction proof of depth 4, handshake and wait are unbounded PDR proofs.

[tasks]
handshake
wait
rejected

[options]
mode prove
rejected: depth 4

[engines]
handshake: abc pdr
wait: abc pdr
rejected: smtbmc yices

[script]
handshake: read_slang -D SYNTHESIS tbx_pkg.sv tbx_ram_sp.sv tbx_stage.sv tbx_sweep.sv tbx_settings.sv tbx_mon_regs.sv tbx_pps_regs.sv tbx_counters.sv tbx_table.sv tbx_regs.sv tbx_regs_formal.sv --top tbx_regs_formal
wait: read_slang -D SYNTHESIS -D CHECK_WAIT tbx_pkg.sv tbx_ram_sp.sv tbx_stage.sv tbx_sweep.sv tbx_settings.sv tbx_mon_regs.sv tbx_pps_regs.sv tbx_counters.sv tbx_table.sv tbx_regs.sv tbx_regs_formal.sv --top tbx_regs_formal
rejected: read_slang -D SYNTHESIS -D CHECK_REJECTED tbx_pkg.sv tbx_ram_sp.sv tbx_stage.sv tbx_sweep.sv tbx_settings.sv tbx_mon_regs.sv tbx_pps_regs.sv tbx_counters.sv tbx_table.sv tbx_regs.sv tbx_regs_formal.sv --top tbx_regs_formal
prep -top tbx_regs_formal

[files]
rtl/tbx_pkg.sv
rtl/tbx_ram_sp.sv
rtl/tbx_stage.sv
rtl/tbx_sweep.sv
rtl/tbx_settings.sv
rtl/tbx_mon_regs.sv
rtl/tbx_pps_regs.sv
rtl/tbx_counters.sv
rtl/tbx_table.sv
rtl/tbx_regs.sv
dv/formal/tbx_regs_formal.sv
