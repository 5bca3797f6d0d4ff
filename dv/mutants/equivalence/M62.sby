# Frame builder and its mutant side by side at 64 tones, outputs compared by induction over an
# invariant that holds every register equal but the mutated take flag. The frame store is read
# once, from the design, because the mutant does not change it.

[options]
mode prove
depth 2

# Use bitwuzla, because yices found no answer within 10 minutes on the two copies of the CRC and
# frame store, and map the small memories to flops for the same reason
[engines]
smtbmc bitwuzla

[script]
read_slang -D TBX_SMALL -D SYNTHESIS tbx_pkg.sv tbx_ram_sp.sv tbx_pkt_fifo.sv gold_pkt.sv gate_pkt.sv M62_miter.sv --top tbx_pkt_miter
prep -top tbx_pkt_miter
memory_map
opt -fast
async2sync

[files]
tbx_pkg.sv gold/rtl/tbx_pkg.sv
tbx_ram_sp.sv gold/rtl/tbx_ram_sp.sv
tbx_pkt_fifo.sv gold/rtl/tbx_pkt_fifo.sv
gold_pkt.sv gold/rtl/tbx_pkt.sv
gate_pkt.sv gate/rtl/tbx_pkt.sv
M62_miter.sv
