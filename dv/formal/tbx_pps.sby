# PPS qualifier against a reference on absolute times, period 24, bounded (BMC depth 26)

[tasks]
prove
reach

[options]
prove: mode bmc
reach: mode cover
depth 26

[engines]
prove: abc bmc3
reach: smtbmc yices

[script]
read_slang -D SYNTHESIS tbx_pkg.sv tbx_pps.sv tbx_pps_formal.sv --top tbx_pps_formal
prep -top tbx_pps_formal

[files]
rtl/tbx_pkg.sv
rtl/tbx_pps.sv
dv/formal/tbx_pps_formal.sv
