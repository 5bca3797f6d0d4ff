# Frame builder, 16 tones
# The held task is unbounded (k-induction, depth 4), and so are the stream and order tasks
# (k-induction, depth 8, with helper properties). The bound task is a bounded model check from
# reset to 78 cycles. Every task leaves the record format free.

[tasks]
stream
held
order: mapped
bound: mapped
# Frame bound one cycle short, which must fail
bound_tight: mapped
# Frames of each format after one of the other
reach

[options]
stream: mode prove
stream: depth 8
held: mode prove
held: depth 4
order: mode prove
order: depth 8
bound: mode bmc
bound: depth 78
bound_tight: mode bmc
bound_tight: depth 78
bound_tight: expect fail
reach: mode cover
reach: depth 80

[engines]
stream: smtbmc yices
held: smtbmc yices
order: smtbmc bitwuzla
bound: abc bmc3
bound_tight: abc bmc3
reach: smtbmc yices

[script]
stream: read_slang -D SYNTHESIS -D HELPERS tbx_pkg.sv tbx_ram_sp.sv tbx_pkt_fifo.sv tbx_pkt.sv tbx_record_pacer.sv tbx_pkt_formal.sv --top tbx_pkt_formal
held: read_slang -D SYNTHESIS -D CHECK_HELD tbx_pkg.sv tbx_ram_sp.sv tbx_pkt_fifo.sv tbx_pkt.sv tbx_record_pacer.sv tbx_pkt_formal.sv --top tbx_pkt_formal
order: read_slang -D SYNTHESIS -D HELPERS -D CHECK_ORDER tbx_pkg.sv tbx_ram_sp.sv tbx_pkt_fifo.sv tbx_pkt.sv tbx_record_pacer.sv tbx_pkt_formal.sv --top tbx_pkt_formal
bound: read_slang -D SYNTHESIS -D CHECK_BOUND tbx_pkg.sv tbx_ram_sp.sv tbx_pkt_fifo.sv tbx_pkt.sv tbx_record_pacer.sv tbx_pkt_formal.sv --top tbx_pkt_formal
bound_tight: read_slang -D SYNTHESIS -D CHECK_BOUND -G FRAME_LIMIT=43 tbx_pkg.sv tbx_ram_sp.sv tbx_pkt_fifo.sv tbx_pkt.sv tbx_record_pacer.sv tbx_pkt_formal.sv --top tbx_pkt_formal
reach: read_slang -D SYNTHESIS -D CHECK_REACH tbx_pkg.sv tbx_ram_sp.sv tbx_pkt_fifo.sv tbx_pkt.sv tbx_record_pacer.sv tbx_pkt_formal.sv --top tbx_pkt_formal
prep -top tbx_pkt_formal
# Map the frame store to flops and split every cell, so that the data bits that the order check
# does not compare drop out of the model. The bound tasks need the same for the witness of a
# failure, which the conversion of the engine's trace rejects on the unmapped store.
mapped: memory_map
mapped: splitcells
mapped: opt_clean

[files]
rtl/tbx_pkg.sv
rtl/tbx_ram_sp.sv
rtl/tbx_pkt_fifo.sv
rtl/tbx_pkt.sv
dv/formal/tbx_record_pacer.sv
dv/formal/tbx_pkt_formal.sv
