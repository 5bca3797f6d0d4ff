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

  // Hold the capture setting at zero
  // The sequencer only copies it into the descriptors and the status, and no control path reads
  // it. Left free, its three flops made PDR miss the cancel proof's limit, where it took 4 s
  // without them.
  always_comb begin
    assume (req.capture_next == '0);
  end

`ifdef CHECK_CANCEL
  // Hand over changes as the register file's change control does
  // Each assumption is proved there, in the protocol task of the register file.
  logic       cancel_q;
  logic       watch;
  logic [2:0] begun;
  logic [1:0] owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_q <= 1'b0;
    end else begin
      cancel_q <= req.change_cancel;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!req.change_cancel || req.change_track);
      assume (!u_follow.cut || !req.change_track);
      assume (!cancel_q || !req.change_ready);
      assume (!req.change_ready || !(req.change_track && req.change_off));
    end
  end

  // Follow the cancels, the channel samples begun since and the tracking landings owed
  tbx_landing_follower u_follow (
      .clk          (clk),
      .rst_n        (rst_n),
      .cs_first     (dut.cs_first),
      .load         (dut.load_go),
      .change_cancel(req.change_cancel),
      .change_track (req.change_track),
      .change_ready (req.change_ready),
      .landed       (rsp.landed),
      .track_landed (rsp.track_landed),
      .watch        (watch),
      .begun        (begun),
      .owed         (owed)
  );

  always_comb begin
    if (rst_n) begin
`ifdef CHECK_LANDINGS
      p_one_landing_per_change : assert (!rsp.track_landed || owed != '0);
`else
      p_no_landing_after_cancel : assert (!(watch && rsp.track_landed && begun >= 3'd4));
`endif
    end
  end
`else
  // Properties
  always_comb begin
    if (rst_n) begin
      p_allowed_not_stopping : assert (!rsp.start_allowed || rsp.state != SEQ_STOPPING);
      p_start_not_stopping : assert (!req.start || rsp.state != SEQ_STOPPING);
      p_state_legal : assert (rsp.state != seq_state_e'(2'd3));
      p_armed_blocks_start : assert (!(pps_status.armed && rsp.start_allowed));
    end
  end
`endif

endmodule
