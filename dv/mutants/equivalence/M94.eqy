# Both builds of the staging divider, one instance each, in a wrapper that the script writes
# because the proof copies only the RTL and this file.

[gold]
write_file gold/stage_builds.sv <<EOT
package stage_builds_pkg;
import tbx_pkg::*;
localparam int unsigned ENTRY_BITS = 2 * PHASE_BITS + AMP_BITS + 1;
typedef struct packed {
logic start;
logic cancel;
logic hold;
logic landed;
logic [WINDOW_BITS-1:0] n;
logic [WINDOW_BITS-1:0] offset;
logic track;
logic signed [TRACK_OFFSET_BITS-1:0] pass_offset;
logic [ENTRY_BITS-1:0] rdata;
plan_t plan;
} stage_req_t;
typedef struct packed {
logic read;
logic [$clog2(CFG_SMALL.tones)-1:0] addr;
logic busy;
logic ready;
stage_wr_t stage_wr;
logic pass_read;
logic [TONE_INDEX_BITS-1:0] pass_tone;
} small_rsp_t;
typedef struct packed {
logic read;
logic [$clog2(CFG_PRODUCT.tones)-1:0] addr;
logic busy;
logic ready;
stage_wr_t stage_wr;
logic pass_read;
logic [TONE_INDEX_BITS-1:0] pass_tone;
} product_rsp_t;
endpackage
module stage_builds
import tbx_pkg::*;
import stage_builds_pkg::*;
(
input logic clk,
input logic rst_n,
input stage_req_t small_req,
output small_rsp_t small_rsp,
input stage_req_t product_req,
output product_rsp_t product_rsp
);
tbx_stage #(.CFG(CFG_SMALL), .req_t(stage_req_t), .rsp_t(small_rsp_t)) u_small (.clk(clk), .rst_n(rst_n), .req(small_req), .rsp(small_rsp));
tbx_stage #(.CFG(CFG_PRODUCT), .req_t(stage_req_t), .rsp_t(product_rsp_t)) u_product (.clk(clk), .rst_n(rst_n), .req(product_req), .rsp(product_rsp));
endmodule
EOT
read_slang gold/rtl/tbx_pkg.sv gold/rtl/tbx_stage.sv gold/stage_builds.sv --top stage_builds
prep -top stage_builds

[gate]
write_file gate/stage_builds.sv <<EOT
package stage_builds_pkg;
import tbx_pkg::*;
localparam int unsigned ENTRY_BITS = 2 * PHASE_BITS + AMP_BITS + 1;
typedef struct packed {
logic start;
logic cancel;
logic hold;
logic landed;
logic [WINDOW_BITS-1:0] n;
logic [WINDOW_BITS-1:0] offset;
logic track;
logic signed [TRACK_OFFSET_BITS-1:0] pass_offset;
logic [ENTRY_BITS-1:0] rdata;
plan_t plan;
} stage_req_t;
typedef struct packed {
logic read;
logic [$clog2(CFG_SMALL.tones)-1:0] addr;
logic busy;
logic ready;
stage_wr_t stage_wr;
logic pass_read;
logic [TONE_INDEX_BITS-1:0] pass_tone;
} small_rsp_t;
typedef struct packed {
logic read;
logic [$clog2(CFG_PRODUCT.tones)-1:0] addr;
logic busy;
logic ready;
stage_wr_t stage_wr;
logic pass_read;
logic [TONE_INDEX_BITS-1:0] pass_tone;
} product_rsp_t;
endpackage
module stage_builds
import tbx_pkg::*;
import stage_builds_pkg::*;
(
input logic clk,
input logic rst_n,
input stage_req_t small_req,
output small_rsp_t small_rsp,
input stage_req_t product_req,
output product_rsp_t product_rsp
);
tbx_stage #(.CFG(CFG_SMALL), .req_t(stage_req_t), .rsp_t(small_rsp_t)) u_small (.clk(clk), .rst_n(rst_n), .req(small_req), .rsp(small_rsp));
tbx_stage #(.CFG(CFG_PRODUCT), .req_t(stage_req_t), .rsp_t(product_rsp_t)) u_product (.clk(clk), .rst_n(rst_n), .req(product_req), .rsp(product_rsp));
endmodule
EOT
read_slang gate/rtl/tbx_pkg.sv gate/rtl/tbx_stage.sv gate/stage_builds.sv --top stage_builds
prep -top stage_builds

[strategy sat]
use sat
depth 2
