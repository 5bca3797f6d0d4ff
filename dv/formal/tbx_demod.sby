# Result hand-off of the demodulator, 16 tones, unbounded (k-induction of depth 4 with helper
# properties that follow the drain from the last finish and the read from the last take)

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS tbx_pkg.sv tbx_ram_sp.sv tbx_desc_fifo.sv tbx_demod_acc.sv tbx_result_buf.sv tbx_demod.sv tbx_demod_formal.sv --top tbx_demod_formal
prep -top tbx_demod_formal

[files]
rtl/tbx_pkg.sv
rtl/tbx_ram_sp.sv
rtl/tbx_desc_fifo.sv
rtl/tbx_demod_acc.sv
rtl/tbx_result_buf.sv
rtl/tbx_demod.sv
dv/formal/tbx_demod_formal.sv
