# Descriptor FIFO, depth 4 as built, unbounded (PDR)

[options]
mode prove

[engines]
# Toggle off the anytime schedule that the engine sets, as for the sequencer's cancel task
abc pdr -l

[script]
read_slang -D SYNTHESIS tbx_pkg.sv tbx_desc_fifo.sv tbx_desc_fifo_formal.sv --top tbx_desc_fifo_formal
prep -top tbx_desc_fifo_formal

[files]
rtl/tbx_pkg.sv
rtl/tbx_desc_fifo.sv
dv/formal/tbx_desc_fifo_formal.sv
