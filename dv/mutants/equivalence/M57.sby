# Demodulator and its mutant side by side, outputs compared by induction over an invariant that
# holds every register equal but the completion's drained bit, which may differ only while no
# window is pending. The descriptor FIFO, accumulators and result buffer are replaced by free
# outputs that are assumed equal in both copies while their inputs have been equal.

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D TBX_SMALL -D SYNTHESIS tbx_pkg.sv gold_demod.sv gate_demod.sv M57_miter.sv --top tbx_demod_miter
prep -top tbx_demod_miter
async2sync
setundef -undriven -anyseq

[files]
tbx_pkg.sv gold/rtl/tbx_pkg.sv
gold_demod.sv gold/rtl/tbx_demod.sv
gate_demod.sv gate/rtl/tbx_demod.sv
M57_miter.sv
