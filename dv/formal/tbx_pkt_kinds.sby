# Frame builder with both frame kinds, 16 tones, E_max 4, record format 0
# The choice task is unbounded (k-induction, depth 3). The order and stream tasks are bounded model
# checks from reset, to 20 and 18 cycles.

[tasks]
choice
order
stream
reach

[options]
choice: mode prove
choice: depth 3
order: mode bmc
order: depth 20
stream: mode bmc
stream: depth 18
reach: mode cover
reach: depth 30

[engines]
choice: smtbmc yices
order: abc bmc3
stream: abc bmc3
reach: smtbmc yices

[script]
choice: read_slang -D SYNTHESIS -D CHECK_CHOICE tbx_pkg.sv tbx_ram_sp.sv tbx_pkt_fifo.sv tbx_pkt.sv tbx_record_pacer.sv tbx_pkt_kinds_formal.sv --top tbx_pkt_kinds_formal
order: read_slang -D SYNTHESIS -D CHECK_ORDER tbx_pkg.sv tbx_ram_sp.sv tbx_pkt_fifo.sv tbx_pkt.sv tbx_record_pacer.sv tbx_pkt_kinds_formal.sv --top tbx_pkt_kinds_formal
stream: read_slang -D SYNTHESIS -D CHECK_STREAM tbx_pkg.sv tbx_ram_sp.sv tbx_pkt_fifo.sv tbx_pkt.sv tbx_record_pacer.sv tbx_pkt_kinds_formal.sv --top tbx_pkt_kinds_formal
reach: read_slang -D SYNTHESIS -D CHECK_REACH tbx_pkg.sv tbx_ram_sp.sv tbx_pkt_fifo.sv tbx_pkt.sv tbx_record_pacer.sv tbx_pkt_kinds_formal.sv --top tbx_pkt_kinds_formal
prep -top tbx_pkt_kinds_formal

[files]
rtl/tbx_pkg.sv
rtl/tbx_ram_sp.sv
rtl/tbx_pkt_fifo.sv
rtl/tbx_pkt.sv
dv/formal/tbx_record_pacer.sv
dv/formal/tbx_pkt_kinds_formal.sv
