// PPS registers

module tbx_pps_regs
  import tbx_pkg::*;
#(
    parameter type req_t = page_req_t,
    parameter type rsp_t = page_rsp_t
) (
    input  logic        clk,
    input  logic        rst_n,
    input  req_t        req,
    output rsp_t        rsp,
    input  time_rsp_t   time_rsp,
    output pps_cfg_t    pps_cfg,
    input  pps_status_t pps_status
);

  // Placeholder page: every offset unmapped, PPS off
  assign rsp.rdata = '0;
  assign rsp.fail  = req.access ? ERROR_BITS'(1 << ERR_ADDRESS) : '0;
  assign pps_cfg   = '0;

  logic unused;
  assign unused = ^{clk, rst_n, req, time_rsp, pps_status};

endmodule
