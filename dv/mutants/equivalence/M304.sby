# Event store and its mutant side by side at 64 tones, outputs compared by induction over an
# invariant that holds every register equal but the coincidence history, whose slots are related
# by the age of the window they hold. The mutated package is renamed so that both copies can be
# read in one design.

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
!sed -e 's/\btbx_pkg\b/tbx_pkg_gate/g' gate_pkg.sv > gate_pkg_renamed.sv
!sed -e 's/\btbx_pkg\b/tbx_pkg_gate/g' -e 's/^module tbx_event\b/module tbx_event_gate/' gate_event.sv > gate_event_renamed.sv
read_slang -D TBX_SMALL -D SYNTHESIS tbx_pkg.sv gate_pkg_renamed.sv tbx_ram_sp.sv tbx_event.sv gate_event_renamed.sv M304_miter.sv --top tbx_event_history_miter
prep -top tbx_event_history_miter
memory_map
opt_clean
async2sync

[files]
tbx_pkg.sv gold/rtl/tbx_pkg.sv
gate_pkg.sv gate/rtl/tbx_pkg.sv
tbx_ram_sp.sv gold/rtl/tbx_ram_sp.sv
tbx_event.sv gold/rtl/tbx_event.sv
gate_event.sv gate/rtl/tbx_event.sv
M304_miter.sv
