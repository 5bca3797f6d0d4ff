# Result hand-off of the demodulator, 16 tones
# Bounded model check from reset to 300 cycles, which holds the first window through its read.

[options]
mode bmc
depth 300

[engines]
abc bmc3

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
