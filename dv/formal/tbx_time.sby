# Window sequencer, 64 tones

[tasks]
prove: default
cancel: default
# One landing per completed tracking pass, which PDR does not close within the limit
landings

[options]
mode prove
prove: depth 4

[engines]
prove: smtbmc yices
# Toggle off the anytime schedule that the engine sets, whose time slices made this proof take
# from 8 s to past the limit on one model
cancel: abc pdr -l
landings: abc pdr -l

[script]
prove: read_slang -D SYNTHESIS tbx_pkg.sv tbx_pps.sv tbx_time.sv tbx_landing_follower.sv tbx_time_formal.sv --top tbx_time_formal
cancel: read_slang -D SYNTHESIS -D CHECK_CANCEL tbx_pkg.sv tbx_pps.sv tbx_time.sv tbx_landing_follower.sv tbx_time_formal.sv --top tbx_time_formal
landings: read_slang -D SYNTHESIS -D CHECK_CANCEL -D CHECK_LANDINGS tbx_pkg.sv tbx_pps.sv tbx_time.sv tbx_landing_follower.sv tbx_time_formal.sv --top tbx_time_formal
prep -top tbx_time_formal

[files]
rtl/tbx_pkg.sv
rtl/tbx_pps.sv
rtl/tbx_time.sv
dv/formal/tbx_landing_follower.sv
dv/formal/tbx_time_formal.sv
