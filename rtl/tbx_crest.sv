// PLACEHOLDER: crest meter, to be written

module tbx_crest
  import tbx_pkg::*;
#(
    parameter cfg_t CFG = CFG_PRODUCT
) (
    input  logic          clk,
    input  logic          rst_n,
    input  tick_t         tick,
    input  gen_ctl_t      gen_ctl,
    input  logic          csum_clip,
    input  crest_tap_t    tap,
    output crest_report_t report
);
  assign report = '0;
endmodule
