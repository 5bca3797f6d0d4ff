# Window sequencer, 64 tones, unbounded (k-induction of depth 4)

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS tbx_pkg.sv tbx_pps.sv tbx_time.sv tbx_time_formal.sv --top tbx_time_formal
prep -top tbx_time_formal

[files]
rtl/tbx_pkg.sv
rtl/tbx_pps.sv
rtl/tbx_time.sv
dv/formal/tbx_time_formal.sv
