// Register file proof harness

module tbx_regs_formal
  import tbx_pkg::*;
#(
    parameter int unsigned TONES = CFG_SMALL.tones,
    // Longest wait of a table access, behind the clear pass and then a staging pass of the same bank
    parameter int unsigned WAIT_LIMIT = 2 * TONES - 1,
    // Longest wait of a region access, which the loop bounds
    parameter int unsigned REGION_LIMIT = 3 * TONES / 2 + 32,
    // Longest wait of a capture region access, which the capture unit bounds
    parameter int unsigned CAPTURE_LIMIT = TONES / 2 + 32
) (
    input logic       clk,
    input logic       rst_n,
    input apb_req_t   apb_req,
    input time_rsp_t  time_rsp,
    input fe_status_t fe_status,
    input events_t    events,
    input mon_events_t mon_events,
    input pps_status_t pps_status,
    input track_status_t track_status,
    input capture_status_t capture_status,
    input event_status_t event_status,
    input crest_report_t crest_report
);

  localparam cfg_t CFG = '{
      tones: TONES,
      taps: CFG_SMALL.taps,
      delay_depth: CFG_SMALL.delay_depth,
      desc_depth: CFG_SMALL.desc_depth,
      event_max: CFG_SMALL.event_max
  };
  localparam int unsigned COUNTERS = 7;
  localparam int unsigned WAIT_BITS = $clog2(((WAIT_LIMIT > REGION_LIMIT) ? WAIT_LIMIT
                                                                       : REGION_LIMIT) + 2);

  apb_rsp_t                    apb_rsp;
  time_req_t                   time_req;
  stage_wr_t                   stage_wr;
  tone_cfg_t                   tone_cfg;
  logic      [HEADROOM_BITS-1:0] headroom;
  fe_cfg_t                     fe_cfg;
  mon_cfg_t                    mon_cfg;
  pps_cfg_t                    pps_cfg;
  track_ctl_t                  track_ctl;
  track_ctl_t                  last_ctl;
  capture_ctl_t                capture_ctl;
  capture_ctl_t                last_capture_ctl;
  logic                        last_capture_wait;
  logic                        capture_space;
  logic                        last_region_wait;
  logic                        region_space;
  logic                        started = 1'b0;
  logic                        access;
  logic                        table_space;
  logic                        rejected_write;
  apb_req_t                    last_req;
  logic                        last_waiting;
  logic                        last_setup;
  logic      [WAIT_BITS-1:0]   waited;

  tbx_regs #(
      .CFG(CFG)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .apb_req  (apb_req),
      .apb_rsp  (apb_rsp),
      .time_req (time_req),
      .time_rsp (time_rsp),
      .stage_wr (stage_wr),
      .tone_cfg (tone_cfg),
      .headroom (headroom),
      .fe_cfg   (fe_cfg),
      .fe_status (fe_status),
      .events    (events),
      .mon_cfg   (mon_cfg),
      .mon_events(mon_events),
      .pps_cfg   (pps_cfg),
      .pps_status(pps_status),
      .track_ctl   (track_ctl),
      .track_status(track_status),
      .capture_ctl   (capture_ctl),
      .capture_status(capture_status),
      .event_status  (event_status),
      .crest_report  (crest_report)
  );

  assign access = apb_req.psel && apb_req.penable;
  assign table_space = apb_req.paddr[15:14] == 2'b10;
  assign region_space = apb_req.paddr[15:14] == 2'b11;
  assign capture_space = apb_req.paddr[15:14] == 2'b01;
  assign rejected_write = apb_rsp.pready && apb_rsp.pslverr && apb_req.pwrite;

  // Reset once at the start
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  // Keep the sequencer state legal
  always_comb assume (time_rsp.state != seq_state_e'(2'd3));

  // Land only a change that is ready, as the sequencer does
  // A tracking landing comes alone and is the only landing of a tracking change.
  always_comb begin
    assume (!time_rsp.landed || (time_req.change_ready && !time_req.change_track));
    assume (!time_rsp.track_landed || (time_req.change_ready && time_req.change_track));
  end

  // Answer the region as the loop does, at most REGION_LIMIT cycles into the access
  // The loop asks for a pass only once it has drained a window, which ends long after the clear
  // pass, so no request comes during that pass.
  always_comb begin
    assume (!track_status.request || !dut.change_rsp.clear_busy);
    assume (!track_status.region_done || track_ctl.region_access);
    assume (track_status.outliers <= 2'd2 && track_status.reacquires <= 2'd2
        && track_status.bound_hits <= 2'd2);
`ifdef CHECK_WAIT
    assume (!track_ctl.region_access || waited < WAIT_BITS'(REGION_LIMIT)
        || track_status.region_done);
`endif
  end

  // Keep the loop and the search apart, as the register rules do
  // GO is refused while the loop is on, and TRACK_MODE while a search runs, so the loop asks for
  // no pass from GO to the end of the search and has no change in flight at GO.
  always_comb begin
    assume (!track_status.request || !(dut.change_rsp.search.running
        || dut.u_change.search_req.go));
    assume (!dut.u_change.search_req.go || !dut.u_change.track_pending);
  end

  // Answer the capture region as the capture unit does, at most CAPTURE_LIMIT cycles into the access
  always_comb begin
    assume (!capture_status.region_done || capture_ctl.region_access);
    assume (capture_status.triggers <= 2'd2 && capture_status.truncated <= 2'd2
        && event_status.lost <= 2'd2);
`ifdef CHECK_WAIT
    assume (!capture_ctl.region_access || waited < WAIT_BITS'(CAPTURE_LIMIT)
        || capture_status.region_done);
`endif
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_region_wait  <= 1'b0;
      last_capture_wait <= 1'b0;
    end else begin
      last_region_wait  <= track_ctl.region_access && !track_status.region_done;
      last_capture_wait <= capture_ctl.region_access && !capture_status.region_done;
    end
  end

  always_ff @(posedge clk) last_ctl <= track_ctl;
  always_ff @(posedge clk) last_capture_ctl <= capture_ctl;

  // Follow the APB4 phases
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_setup   <= 1'b0;
      last_waiting <= 1'b0;
    end else begin
      last_setup   <= apb_req.psel && !apb_req.penable;
      last_waiting <= access && !apb_rsp.pready;
    end
  end

  always_ff @(posedge clk) last_req <= apb_req;

  always_comb begin
    assume (!apb_req.penable || apb_req.psel);
    if (!rst_n) begin
      assume (!apb_req.psel);
    end else if (last_setup || last_waiting) begin
      assume (access);
      assume (apb_req.paddr == last_req.paddr && apb_req.pwrite == last_req.pwrite);
      assume (apb_req.pwdata == last_req.pwdata && apb_req.pstrb == last_req.pstrb);
    end else begin
      assume (!apb_req.penable);
    end
  end

  // Count wait states of the current access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited <= '0;
    end else if (access && !apb_rsp.pready) begin
      waited <= waited + 1'b1;
    end else begin
      waited <= '0;
    end
  end

  // Snapshot of the state that a rejected write must leave alone
  typedef struct packed {
    logic [WINDOW_BITS-1:0]   n_next;
    logic [WINDOW_BITS-1:0]   n_pending;
    logic                     pending;
    logic                     pending_swap;
    logic                     pending_new_n;
    logic                     active_bank;
    logic                     stage_bank;
    logic [DELAY_BITS-1:0]    delay;
    logic [HEADROOM_BITS-1:0] headroom;
    fe_cfg_t                  fe_cfg;
    logic [31:0]              word0;
    logic [31:0]              count_high;
    track_mode_e              track_mode;
    track_cfg_t               track_cfg;
    logic                     track_written;
    capture_cfg_t             capture_cfg;
    capture_tag_t             capture_written;
    excite_e                  excite_written;
    plan_t                    plan_pending;
    plan_t                    plan_active;
  } state_t;

  state_t                  now;
  state_t                  previous;
  logic                    check_state;
  logic [COUNTERS-1:0]     counter_kept;
  logic [COUNTERS-1:0][31:0] counter_before;
  logic [COUNTERS-1:0]     event_before;

  assign now = '{
          n_next: dut.u_main.n_next,
          n_pending: dut.u_change.n_pending,
          pending: dut.u_change.pending,
          pending_swap: dut.u_change.pending_swap,
          pending_new_n: dut.u_change.pending_new_n,
          active_bank: dut.u_change.active_bank,
          stage_bank: dut.u_change.stage_bank,
          delay: dut.u_main.delay,
          headroom: dut.change_rsp.headroom_written,
          fe_cfg: dut.change_rsp.fe_written,
          word0: dut.word0,
          count_high: dut.u_main.count_high,
          track_mode: dut.track_mode,
          track_cfg: dut.track_cfg,
          track_written: dut.change_rsp.track_written,
          capture_cfg: dut.capture_cfg,
          capture_written: dut.change_rsp.capture_written,
          excite_written: dut.change_rsp.excite_written,
          plan_pending: dut.u_change.plan_pending,
          plan_active: dut.u_change.plan_active
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_state <= 1'b0;
    end else begin
      check_state <= rejected_write && !time_rsp.landed && !track_status.request
          && !dut.u_change.search_pass;
    end
  end

  always_ff @(posedge clk) begin
    previous       <= now;
    event_before <= dut.u_main.u_counters.event_bits;
    for (int index = 0; index < COUNTERS; index++) begin
      counter_before[index] <= dut.u_main.u_counters.counter[index];
    end
  end

  // A counter after a rejected write only counts its event
  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    assign counter_kept[index] = dut.u_main.u_counters.counter[index] ==
        ((event_before[index] && counter_before[index] != '1) ? counter_before[index] + 1'b1
                                                               : counter_before[index]);
  end

`ifdef CHECK_PROTOCOL
  // Follow the words of each staging pass from their read to the lanes
  logic stage_start;
  logic stage_track;
  logic cancel;
  logic track_start;
  logic word_read;
  logic track_word_read;
  logic after_cancel;
  logic cut;
  logic overdue;
  logic cancel_q;

  assign stage_start = dut.u_change.table_req.stage_start;
  assign stage_track = dut.u_change.table_req.stage_track;
  assign cancel = dut.u_change.cancel;
  assign track_start = dut.u_change.track_start;

  tbx_change_follower #(
      .TONES(TONES)
  ) u_follow (
      .clk            (clk),
      .rst_n          (rst_n),
      .stage_start    (stage_start),
      .stage_track    (stage_track),
      .stage_read     (dut.u_change.u_table.stage_rsp.read),
      .cancel         (cancel),
      .change_cancel  (time_req.change_cancel),
      .landed         (time_rsp.landed),
      .track_start    (track_start),
      .word_read      (word_read),
      .track_word_read(track_word_read),
      .after_cancel   (after_cancel),
      .cut            (cut),
      .overdue        (overdue)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_q <= 1'b0;
    end else begin
      cancel_q <= time_req.change_cancel;
    end
  end

  // Ask for a pass only while the loop is on, and turn the loop off only at a return's landing
  logic landed_q;
  logic off_q;
  logic track_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed_q   <= 1'b0;
      off_q      <= 1'b0;
      track_on_q <= 1'b0;
    end else begin
      landed_q   <= time_rsp.landed;
      off_q      <= dut.u_change.off_pending;
      track_on_q <= time_rsp.track_on;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!track_status.request || time_rsp.track_on);
      assume (!(track_on_q && !time_rsp.track_on) || (landed_q && off_q));
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
`ifdef CHECK_PASS_TIME
      p_pass_time : assert (!dut.u_change.track_pending || !overdue
          || dut.u_change.table_rsp.stage_ready);
`else
      p_one_change : assert (!(dut.u_change.pending && dut.u_change.track_pending));
      p_pass_alone : assert (!track_start || !(dut.u_change.track_pending
          || dut.change_rsp.stage_busy || dut.u_change.table_rsp.stage_ready));
      p_no_pass_over_host : assert (!(stage_start && stage_track) || !(dut.u_change.pending
          || cancel || dut.u_change.track_pending));
      p_word_after_read : assert (!stage_wr.valid || word_read);
      p_no_track_word_after_cancel : assert (!(stage_wr.valid && track_word_read)
          || !after_cancel);
      p_cancel_with_track : assert (!time_req.change_cancel || time_req.change_track);
      p_track_after_cancel : assert (!cut || !time_req.change_track);
      p_ready_after_cancel : assert (!cancel_q || !time_req.change_ready);
      p_change_kind : assert (!time_req.change_ready
          || !(time_req.change_track && time_req.change_off));
`endif
    end
  end

  always_comb begin
    if (rst_n) begin
      c_track_word : cover (stage_wr.valid && track_word_read);
    end
  end
`else
  // Properties
  always_comb begin
    p_no_response_unasked : assert (!apb_rsp.pready || access);
    p_error_with_ready : assert (!apb_rsp.pslverr || apb_rsp.pready);
    if (rst_n) begin
      p_register_no_wait : assert (!access || table_space || region_space || capture_space
          || apb_rsp.pready);
`ifdef CHECK_WAIT
      p_table_wait_bound : assert (!table_space || waited <= WAIT_BITS'(WAIT_LIMIT));
      p_region_wait_bound : assert (!region_space || waited <= WAIT_BITS'(REGION_LIMIT));
      p_capture_wait_bound : assert (!capture_space || waited <= WAIT_BITS'(CAPTURE_LIMIT));
`elsif CHECK_REJECTED
      p_rejected_keeps_state : assert (!check_state || now == previous);
      p_rejected_keeps_counters : assert (!check_state || counter_kept == '1);
      p_access_copies : assert (dut.respond == dut.access && dut.idle == !dut.access);
      p_unit_select_one : assert (!dut.access
          || (dut.unit_select & (dut.unit_select - 1'b1)) == '0);
      p_word_select_one : assert (!dut.access || (dut.u_main.word_select != '0
          && (dut.u_main.word_select & (dut.u_main.word_select - 1'b1)) == '0));
`else
      p_rejected_no_command : assert (!rejected_write || !(time_req.start || time_req.stop
          || track_ctl.cancel || time_req.change_cancel));
      p_rejected_no_table_write : assert (!rejected_write || !(dut.host_en && dut.host_we));
      p_start_when_allowed : assert (!time_req.start || time_rsp.start_allowed);
      p_region_done_completes : assert (!track_status.region_done || apb_rsp.pready);
      p_region_waits_for_done : assert (!track_ctl.region_access || apb_rsp.pready
          == track_status.region_done);
      p_region_held : assert (!last_region_wait || (track_ctl.region_access
          && track_ctl.region_write == last_ctl.region_write
          && track_ctl.region_tone == last_ctl.region_tone
          && track_ctl.region_word == last_ctl.region_word
          && track_ctl.region_wdata == last_ctl.region_wdata));
      p_region_in_range : assert (!track_ctl.region_access || (track_ctl.region_tone < TONES
          && (!track_ctl.region_write || track_ctl.region_word < 2'd2)));
      p_rejected_no_region : assert (!(apb_rsp.pready && apb_rsp.pslverr)
          || !(track_ctl.region_access || capture_ctl.region_access));
      p_capture_waits_for_done : assert (!capture_ctl.region_access || apb_rsp.pready
          == capture_status.region_done);
      p_capture_held : assert (!last_capture_wait || (capture_ctl.region_access
          && capture_ctl.region_write == last_capture_ctl.region_write
          && capture_ctl.region_tone == last_capture_ctl.region_tone
          && capture_ctl.region_word == last_capture_ctl.region_word
          && capture_ctl.region_wdata == last_capture_ctl.region_wdata));
      p_capture_in_range : assert (!capture_ctl.region_access
          || (capture_ctl.region_tone < TONES
          && (!capture_ctl.region_write || capture_ctl.region_word < 2'd2)));
      p_one_region : assert (!(track_ctl.region_access && capture_ctl.region_access));
      p_no_track_over_host : assert (!(dut.u_change.table_req.stage_start
          && dut.u_change.table_req.stage_track) || !dut.u_change.pending);
      p_cancel_with_tracking : assert (!dut.u_change.table_req.stage_cancel
          || dut.u_change.sweep_rsp.cancel || dut.u_change.track_pending);
      p_access_phase : assert (dut.access == access);
      p_request_captured : assert (!access || (dut.address == apb_req.paddr
          && dut.write == apb_req.pwrite && (!dut.write || (dut.wdata == apb_req.pwdata
          && dut.strobe_full == (apb_req.pstrb == 4'hF)))));
`endif
    end
  end
`endif

endmodule
