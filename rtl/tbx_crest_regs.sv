// PLACEHOLDER: crest register page, to be written

module tbx_crest_regs
  import tbx_pkg::*;
#(
    parameter type req_t    = page_req_t,
    parameter type rsp_t    = page_rsp_t,
    parameter type status_t = logic
) (
    input  logic            clk,
    input  logic            rst_n,
    input  req_t            req,
    output rsp_t            rsp,
    input  status_t         status,
    input  time_rsp_t       time_rsp,
    input  logic            track_busy,
    input  crest_report_t   report,
    output crest_page_ctl_t ctl
);
  assign rsp = '0;
  assign ctl = '0;
endmodule
