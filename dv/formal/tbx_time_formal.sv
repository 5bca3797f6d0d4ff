// Window sequencer proof harness

module tbx_time_formal
  import tbx_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input time_req_t req,
    input logic      pps,
    input pps_cfg_t  pps_cfg
);

  localparam cfg_t CFG = CFG_SMALL;

  time_rsp_t  rsp;
  tick_t      tick;
  gen_ctl_t   gen_ctl;
  desc_push_t desc_push;
  pps_status_t pps_status;
  time_flush_t flush;
  logic       started = 1'b0;

  tbx_time #(
      .CFG(CFG)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (req),
      .rsp      (rsp),
      .tick     (tick),
      .gen_ctl   (gen_ctl),
      .desc_push (desc_push),
      .pps       (pps),
      .pps_cfg   (pps_cfg),
      .pps_status(pps_status),
      .flush     (flush)
  );

  // Reset once at the start
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  // Commands as the register file issues them
  always_comb begin
    if (rst_n) begin
      assume (!req.start || rsp.start_allowed);
      assume (!(req.start && req.stop));
      assume (req.delay >= DELAY_BITS'(DELAY_MIN));
      assume (req.n_pending >= WINDOW_BITS'(N_MIN) && !req.n_pending[0]);
      assume (!pps_cfg.arm || rsp.start_allowed);
      assume (!(pps_cfg.arm && pps_cfg.disarm));
      assume (pps_cfg.load_time[3:0] == '0);
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      p_allowed_not_stopping : assert (!rsp.start_allowed || rsp.state != SEQ_STOPPING);
      p_start_not_stopping : assert (!req.start || rsp.state != SEQ_STOPPING);
      p_state_legal : assert (rsp.state != seq_state_e'(2'd3));
      p_armed_blocks_start : assert (!(pps_status.armed && rsp.start_allowed));
    end
  end

endmodule
