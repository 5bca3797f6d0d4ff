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

`ifdef CHECK_CANCEL
  // Hand over changes as the register file's change control does
  // Each assumption is proved there, in the protocol task of the register file.
  logic cancel_q;
  logic cut;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_q <= 1'b0;
      cut      <= 1'b0;
    end else begin
      cancel_q <= req.change_cancel;
      if (req.change_cancel) begin
        cut <= 1'b1;
      end else if (rsp.landed) begin
        cut <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!req.change_cancel || req.change_track);
      assume (!cut || !req.change_track);
      assume (!cancel_q || !req.change_ready);
      assume (!req.change_ready || !(req.change_track && req.change_off));
    end
  end

  // Count the channel samples begun since the cancel, a counter load as many as the watch needs
  localparam int unsigned FAR = 7;

  logic       watch;
  logic [2:0] begun_q;
  logic [2:0] begun;

  assign begun = (begun_q == 3'(FAR)) ? begun_q : begun_q + 3'(dut.cs_first);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch   <= 1'b0;
      begun_q <= '0;
    end else begin
      if (req.change_cancel) begin
        watch <= 1'b1;
      end else if (!cut && req.change_track) begin
        watch <= 1'b0;
      end
      if (req.change_cancel) begin
        begun_q <= '0;
      end else if (dut.load_go) begin
        begun_q <= 3'(FAR);
      end else begin
        begun_q <= begun;
      end
    end
  end

  // Count the tracking landings owed, one for each tracking change whose pass has completed
  logic       ready_before;
  logic [1:0] owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_before <= 1'b0;
      owed         <= '0;
    end else begin
      ready_before <= req.change_ready;
      if (req.change_ready && !ready_before && req.change_track) begin
        if (!rsp.track_landed && owed != 2'd3) begin
          owed <= owed + 1'b1;
        end
      end else if (rsp.track_landed && owed != '0) begin
        owed <= owed - 1'b1;
      end
    end
  end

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
