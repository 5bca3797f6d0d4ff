// Quality monitor registers

module tbx_mon_regs
  import tbx_pkg::*;
#(
    parameter type req_t = page_req_t,
    parameter type rsp_t = page_rsp_t
) (
    input  logic        clk,
    input  logic        rst_n,
    input  req_t        req,
    output rsp_t        rsp,
    output mon_cfg_t    mon_cfg,
    input  mon_events_t mon_events
);

  // Placeholder page: every offset unmapped, monitor off
  assign rsp.rdata = '0;
  assign rsp.fail  = req.access ? ERROR_BITS'(1 << ERR_ADDRESS) : '0;
  assign mon_cfg   = '0;

  logic unused;
  assign unused = ^{clk, rst_n, req, mon_events};

endmodule
