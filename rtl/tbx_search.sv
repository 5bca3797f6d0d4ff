// PLACEHOLDER: search sequencer, to be written

module tbx_search
  import tbx_pkg::*;
#(
    parameter cfg_t CFG   = CFG_PRODUCT,
    parameter type  req_t = search_req_t,
    parameter type  rsp_t = search_rsp_t
) (
    input  logic clk,
    input  logic rst_n,
    input  req_t req,
    output rsp_t rsp
);
  assign rsp = '0;
endmodule
