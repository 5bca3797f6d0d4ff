# Result buffer and its mutant side by side, outputs compared by induction over an invariant that
# holds every register and bank port equal but the drain bank flop. The bank RAMs are left out,
# and the mutated copy reads the free read data of the other copy's banks.

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D TBX_SMALL -D SYNTHESIS tbx_pkg.sv gold_result_buf.sv gate_result_buf.sv M176_miter.sv --top tbx_result_buf_bank_miter
hierarchy -top tbx_result_buf_bank_miter
proc
flatten
connect -set gate.g_bank[0].u_ram.free_data gold.g_bank[0].u_ram.free_data
connect -set gate.g_bank[1].u_ram.free_data gold.g_bank[1].u_ram.free_data
setundef -undriven -anyseq
prep -top tbx_result_buf_bank_miter
async2sync

[files]
tbx_pkg.sv gold/rtl/tbx_pkg.sv
gold_result_buf.sv gold/rtl/tbx_result_buf.sv
gate_result_buf.sv gate/rtl/tbx_result_buf.sv
M176_miter.sv
