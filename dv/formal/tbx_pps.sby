# PPS qualifier against a reference on absolute times, period 24
# The properties are unbounded (k-induction of depth 8) and the cover runs to 26 cycles.

[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 8
reach: mode cover
reach: depth 26

[engines]
prove: smtbmc yices
reach: smtbmc yices

[script]
read_slang -D SYNTHESIS tbx_pkg.sv tbx_pps.sv tbx_pps_formal.sv --top tbx_pps_formal
prep -top tbx_pps_formal

[files]
rtl/tbx_pkg.sv
rtl/tbx_pps.sv
dv/formal/tbx_pps_formal.sv
