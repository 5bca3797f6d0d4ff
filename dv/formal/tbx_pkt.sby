# Frame builder, 16 tones
# Only the held task is unbounded (k-induction, depth 4). The other tasks are bounded model checks
# from reset: stream to 45 cycles, order to 26 cycles and bound to 78 cycles.

[tasks]
stream
held
order
bound

[options]
stream: mode bmc
stream: depth 45
held: mode prove
held: depth 4
order: mode bmc
order: depth 26
bound: mode bmc
bound: depth 78

[engines]
stream: smtbmc bitwuzla
held: smtbmc yices
order: abc bmc3
bound: smtbmc yices

[script]
stream: read_slang -D SYNTHESIS tbx_pkg.sv tbx_ram_sp.sv tbx_pkt.sv tbx_pkt_formal.sv --top tbx_pkt_formal
held: read_slang -D SYNTHESIS -D CHECK_HELD tbx_pkg.sv tbx_ram_sp.sv tbx_pkt.sv tbx_pkt_formal.sv --top tbx_pkt_formal
order: read_slang -D SYNTHESIS -D CHECK_ORDER tbx_pkg.sv tbx_ram_sp.sv tbx_pkt.sv tbx_pkt_formal.sv --top tbx_pkt_formal
bound: read_slang -D SYNTHESIS -D CHECK_BOUND tbx_pkg.sv tbx_ram_sp.sv tbx_pkt.sv tbx_pkt_formal.sv --top tbx_pkt_formal
prep -top tbx_pkt_formal

[files]
rtl/tbx_pkg.sv
rtl/tbx_ram_sp.sv
rtl/tbx_pkt.sv
dv/formal/tbx_pkt_formal.sv
