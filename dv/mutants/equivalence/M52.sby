# Analysis bank and its mutant side by side from the same power-up state, every flop zero.
# Signal correspondence merges the flops that the two copies hold equal, and PDR proves the outputs
# equal on what remains.

[options]
mode prove

[engines]
abc &get; &scorr; &put; pdr

[script]
read_slang -D TBX_SMALL -D SYNTHESIS tbx_pkg.sv tbx_proto_pkg.sv tbx_fft16.sv tbx_split_tree.sv gold_anly.sv gate_anly.sv M52_miter.sv --top tbx_anly_miter
prep -top tbx_anly_miter
flatten
memory_map
opt_clean
async2sync
zinit -all

[files]
tbx_pkg.sv gold/rtl/tbx_pkg.sv
tbx_proto_pkg.sv gold/rtl/tbx_proto_pkg.sv
tbx_fft16.sv gold/rtl/tbx_fft16.sv
tbx_split_tree.sv gold/rtl/tbx_split_tree.sv
gold_anly.sv gold/rtl/tbx_anly.sv
gate_anly.sv gate/rtl/tbx_anly.sv
M52_miter.sv
