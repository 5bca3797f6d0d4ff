# Sweep sequencer and its mutant side by side, outputs compared by induction over an invariant
# that holds every register equal but the mutated flag

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D TBX_SMALL tbx_pkg.sv gold_sweep.sv gate_sweep.sv M45_miter.sv --top tbx_sweep_miter
prep -top tbx_sweep_miter
async2sync

[files]
tbx_pkg.sv gold/rtl/tbx_pkg.sv
gold_sweep.sv gold/rtl/tbx_sweep.sv
gate_sweep.sv gate/rtl/tbx_sweep.sv
M45_miter.sv
