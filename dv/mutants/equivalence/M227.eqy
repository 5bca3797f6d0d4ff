# Both builds of the event store, one instance each, in a wrapper that the config writes. The
# product build's event banks are macros, which are read as black boxes in both copies.

[gold]
write_file gold/event_builds.sv <<EOT
module event_builds
import tbx_pkg::*;
(
input logic clk,
input logic rst_n,
input logic small_drain_start,
input frame_hdr_t small_drain_hdr,
input capture_cfg_t small_cfg,
input event_pair_t small_event_pair,
input logic small_event_take,
output logic small_event_ready,
output logic [SEQ_BITS-1:0] small_event_seq,
output event_stream_t small_stream,
output event_status_t small_status,
input logic product_drain_start,
input frame_hdr_t product_drain_hdr,
input capture_cfg_t product_cfg,
input event_pair_t product_event_pair,
input logic product_event_take,
output logic product_event_ready,
output logic [SEQ_BITS-1:0] product_event_seq,
output event_stream_t product_stream,
output event_status_t product_status
);
tbx_event #(.CFG(CFG_SMALL)) u_small (.clk(clk), .rst_n(rst_n), .drain_start(small_drain_start), .drain_hdr(small_drain_hdr), .cfg(small_cfg), .event_pair(small_event_pair), .event_ready(small_event_ready), .event_seq(small_event_seq), .event_take(small_event_take), .stream(small_stream), .status(small_status));
tbx_event #(.CFG(CFG_PRODUCT)) u_product (.clk(clk), .rst_n(rst_n), .drain_start(product_drain_start), .drain_hdr(product_drain_hdr), .cfg(product_cfg), .event_pair(product_event_pair), .event_ready(product_event_ready), .event_seq(product_event_seq), .event_take(product_event_take), .stream(product_stream), .status(product_status));
endmodule
EOT
read_slang gold/rtl/tbx_pkg.sv gold/rtl/tbx_ram_sp.sv gold/macros/fakeram_256x128.sv gold/macros/fakeram_model.sv gold/rtl/tbx_event.sv gold/event_builds.sv --top event_builds --blackboxed-module fakeram_256x128
prep -top event_builds
memory_map

[gate]
write_file gate/event_builds.sv <<EOT
module event_builds
import tbx_pkg::*;
(
input logic clk,
input logic rst_n,
input logic small_drain_start,
input frame_hdr_t small_drain_hdr,
input capture_cfg_t small_cfg,
input event_pair_t small_event_pair,
input logic small_event_take,
output logic small_event_ready,
output logic [SEQ_BITS-1:0] small_event_seq,
output event_stream_t small_stream,
output event_status_t small_status,
input logic product_drain_start,
input frame_hdr_t product_drain_hdr,
input capture_cfg_t product_cfg,
input event_pair_t product_event_pair,
input logic product_event_take,
output logic product_event_ready,
output logic [SEQ_BITS-1:0] product_event_seq,
output event_stream_t product_stream,
output event_status_t product_status
);
tbx_event #(.CFG(CFG_SMALL)) u_small (.clk(clk), .rst_n(rst_n), .drain_start(small_drain_start), .drain_hdr(small_drain_hdr), .cfg(small_cfg), .event_pair(small_event_pair), .event_ready(small_event_ready), .event_seq(small_event_seq), .event_take(small_event_take), .stream(small_stream), .status(small_status));
tbx_event #(.CFG(CFG_PRODUCT)) u_product (.clk(clk), .rst_n(rst_n), .drain_start(product_drain_start), .drain_hdr(product_drain_hdr), .cfg(product_cfg), .event_pair(product_event_pair), .event_ready(product_event_ready), .event_seq(product_event_seq), .event_take(product_event_take), .stream(product_stream), .status(product_status));
endmodule
EOT
read_slang gate/rtl/tbx_pkg.sv gate/rtl/tbx_ram_sp.sv gate/macros/fakeram_256x128.sv gate/macros/fakeram_model.sv gate/rtl/tbx_event.sv gate/event_builds.sv --top event_builds --blackboxed-module fakeram_256x128
prep -top event_builds
memory_map

[strategy sat]
use sat
depth 2
