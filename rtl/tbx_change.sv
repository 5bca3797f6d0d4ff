// Changes, held settings and the tone table

module tbx_change
  import tbx_pkg::*;
#(
    parameter cfg_t CFG   = CFG_PRODUCT,
    parameter type  req_t = logic,
    parameter type  rsp_t = logic
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  req_t                           req,
    output rsp_t                           rsp,
    output time_req_t                      time_req,
    // The epoch, the sweep index and most of the count are read by the register file.
    /* verilator lint_off UNUSEDSIGNAL */
    input  time_rsp_t                      time_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output stage_wr_t                      stage_wr,
    output logic       [HEADROOM_BITS-1:0] headroom,
    output fe_cfg_t                        fe_cfg,
    // Only the request and the offsets of a tracking pass are taken here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  track_status_t                  track_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input  crest_report_t                  crest_report
);

  localparam int unsigned TONES = CFG.tones;
  localparam int unsigned TONE_BITS = $clog2(TONES);
  localparam int unsigned BANKS = 2;
  localparam int unsigned ENTRY_BITS = 2 * PHASE_BITS + AMP_BITS + 1;

  // Fields
  localparam int unsigned FE_DC_ENABLE = 4;
  localparam int unsigned FE_DC_FREEZE = 5;
  localparam int unsigned FE_DC_SHIFT_LSB = 8;
  localparam int unsigned FE_IQ_ENABLE = 12;
  localparam int unsigned CAPTURE_ON = 0;
  localparam int unsigned CAPTURE_SELECT_LSB = 4;

  // Plan after reset, off with seed 1
  localparam plan_t PLAN_INIT = '{enable: 1'b0, seed: SEED_BITS'(1)};

  // Count step of two cycles
  localparam logic [31:0] START_TIME_LEAD = 32'(2 * SAMPLES_PER_CYCLE);

  // Tone table interface
  typedef struct packed {
    logic                   complete;
    logic                   host_en;
    logic                   host_we;
    logic                   table_bank;
    logic [TONE_BITS-1:0]   table_tone;
    logic [ENTRY_BITS-1:0]  host_entry;
    logic                   active_bank;
    logic                   pending_swap;
    logic                   stage_bank;
    logic                   stage_start;
    logic                   stage_cancel;
    logic                   stage_track;
    logic                   landed;
    logic [WINDOW_BITS-1:0] n;
    logic [WINDOW_BITS-1:0] offset;
    logic signed [TRACK_OFFSET_BITS-1:0] pass_offset;
    plan_t                  plan;
  } table_req_t;

  typedef struct packed {
    logic                  clear_busy;
    logic [BANKS-1:0]      bank_busy;
    logic                  read_idle;
    logic                  read_done;
    logic [ENTRY_BITS-1:0] read_entry;
    logic                  stage_busy;
    logic                  stage_ready;
    stage_wr_t             stage_wr;
    logic                  pass_read;
    logic [TONE_INDEX_BITS-1:0] pass_tone;
  } table_rsp_t;

  logic          [WINDOW_BITS-1:0] n_pending;
  logic                            pending;
  logic                            pending_swap;
  logic                            pending_new_n;
  logic                            active_bank;
  logic                            stage_bank;
  logic                            sweep_owned;
  logic                            off_pending;
  logic                            track_pending;
  logic                            track_pass;
  logic                            track_start;
  logic                            cancel;
  logic                            track_landed;
  plan_t                           plan_pending;
  plan_t                           plan_active;
  plan_t                           plan_stage;
  logic                            search_pass;
  logic        [             31:0] start_time;

  table_req_t                      table_req;
  table_rsp_t                      table_rsp;
  sweep_req_t                      sweep_req;
  sweep_rsp_t                      sweep_rsp;
  search_req_t                     search_req;
  search_rsp_t                     search_rsp;
  settings_req_t                   settings_req;
  settings_rsp_t                   settings_rsp;

  // Take a tracking pass only with no host change pending or starting
  // A commit or a return to OFF in the request's own cycle cancels the tracking change, so no pass
  // is started for it.
  assign cancel = req.commit || req.write_return;
  assign track_start = track_status.request && !cancel && !pending && !track_pending
      && !sweep_rsp.running;

  // Take a tracking landing only for the change in flight
  // A landing planned before a cancel still arrives while the host pass runs. It is left to the
  // loop, which learns of it from the window tags.
  assign track_landed = time_rsp.track_landed && track_pending;

  // Commit a change and land it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n_pending     <= WINDOW_BITS'(N_RESET);
      pending       <= 1'b0;
      pending_swap  <= 1'b0;
      pending_new_n <= 1'b0;
      active_bank   <= 1'b0;
      stage_bank    <= 1'b0;
      sweep_owned   <= 1'b0;
      off_pending   <= 1'b0;
    end else if (cancel) begin
      pending       <= 1'b1;
      pending_swap  <= req.commit && req.swap;
      pending_new_n <= req.commit && req.new_n;
      stage_bank    <= active_bank ^ (req.commit && req.swap);
      n_pending     <= (req.commit && req.new_n) ? req.n_next : time_rsp.n_active;
      sweep_owned   <= 1'b0;
      off_pending   <= req.write_return;
    end else if (track_start) begin
      stage_bank    <= active_bank;
      n_pending     <= time_rsp.n_active;
      sweep_owned   <= 1'b0;
    end else if (sweep_rsp.pass || search_pass) begin
      pending       <= 1'b1;
      pending_swap  <= 1'b0;
      pending_new_n <= 1'b0;
      stage_bank    <= active_bank;
      n_pending     <= time_rsp.n_active;
      sweep_owned   <= sweep_rsp.pass;
    end else if (sweep_rsp.cancel) begin
      pending       <= 1'b0;
      pending_swap  <= 1'b0;
      pending_new_n <= 1'b0;
    end else if (time_rsp.landed) begin
      pending       <= 1'b0;
      pending_swap  <= 1'b0;
      pending_new_n <= 1'b0;
      active_bank   <= active_bank ^ pending_swap;
      off_pending   <= 1'b0;
    end
  end

  // Stage every pass with the pending plan
  // Only a commit with PLAN and a search candidate or best bring a new plan. Every other pass
  // stages with the plan in force, which the pending plan equals while no change is pending.
  assign search_pass = search_rsp.pass;

  always_comb begin
    plan_stage = plan_pending;
    if (req.commit && req.plan) begin
      plan_stage = req.crest.plan_next;
    end else if (search_pass) begin
      plan_stage = '{enable: 1'b1, seed: search_rsp.seed};
    end
  end

  // Land the pending plan with the change
  // A search candidate starts its pass in the cycle of the previous landing, so the plan in force
  // takes the old pending plan while the pending plan takes the new one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_pending <= PLAN_INIT;
      plan_active  <= PLAN_INIT;
    end else begin
      if (table_req.stage_start) begin
        plan_pending <= plan_stage;
      end
      if (time_rsp.landed) begin
        plan_active <= plan_pending;
      end
    end
  end

  // Follow a tracking change from its request to its landing or cancel
  // The pass flag stays up from the request until the pass has read its last tone.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_pending <= 1'b0;
      track_pass    <= 1'b0;
    end else if (cancel || track_landed) begin
      track_pending <= 1'b0;
      track_pass    <= 1'b0;
    end else if (track_start) begin
      track_pending <= 1'b1;
      track_pass    <= 1'b1;
    end else if (!table_rsp.stage_busy) begin
      track_pass    <= 1'b0;
    end
  end

  // Settings held while windows run
  assign settings_req.write_headroom     = req.write_headroom;
  assign settings_req.write_control      = req.write_control;
  assign settings_req.write_gain         = req.write_gain;
  assign settings_req.write_phase        = req.write_phase;
  assign settings_req.write_track        = req.write_setting;
  assign settings_req.write_capture      = req.write_capture;
  assign settings_req.write_excite       = req.crest.write_excite;
  assign settings_req.excite             = req.crest.excite;
  assign settings_req.headroom           = req.wdata[HEADROOM_BITS-1:0];
  assign settings_req.fields.input_sel   = input_sel_e'(req.wdata[1:0]);
  assign settings_req.fields.dc_enable   = req.wdata[FE_DC_ENABLE];
  assign settings_req.fields.dc_freeze   = req.wdata[FE_DC_FREEZE];
  assign settings_req.fields.dc_shift    = req.wdata[FE_DC_SHIFT_LSB+:4];
  assign settings_req.fields.iq_enable   = req.wdata[FE_IQ_ENABLE];
  assign settings_req.fields.iq_gain     = req.wdata[15:0];
  assign settings_req.fields.iq_phase    = req.wdata[15:0];
  assign settings_req.track              = req.setting_on;
  assign settings_req.track_clear        = time_rsp.landed && off_pending;
  assign settings_req.capture.on         = req.wdata[CAPTURE_ON];
  assign settings_req.capture.output_sel = output_sel_e'(req.wdata[CAPTURE_SELECT_LSB+:2]);
  assign settings_req.state              = time_rsp.state;
  assign settings_req.landed             = time_rsp.settings_landed;
  assign settings_req.cs_first           = !time_rsp.count[2];
  assign settings_req.delay              = req.delay;

  tbx_settings #(
      .req_t(settings_req_t),
      .rsp_t(settings_rsp_t)
  ) u_settings (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (settings_req),
      .rsp  (settings_rsp)
  );

  // Sweep sequencer
  // An engine stop that is accepted ends the sweep like its own STOP.
  assign sweep_req.go         = req.sweep_go;
  assign sweep_req.stop       = req.sweep_stop || (req.stop && time_rsp.state == SEQ_RUNNING);
  assign sweep_req.step       = req.sweep_step;
  assign sweep_req.windows    = req.sweep_k;
  assign sweep_req.steps      = req.sweep_count;
  assign sweep_req.end_return = req.sweep_return;
  assign sweep_req.n          = time_rsp.n_active;
  assign sweep_req.win_start  = time_rsp.win_start;
  assign sweep_req.landed     = time_rsp.landed;
  assign sweep_req.staged     = table_rsp.stage_ready;

  tbx_sweep #(
      .CFG  (CFG),
      .req_t(sweep_req_t),
      .rsp_t(sweep_rsp_t)
  ) u_sweep (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (sweep_req),
      .rsp  (sweep_rsp)
  );

  // Take the timestamp of the next window start one cycle early
  // The start pulse comes in the cycle before the one whose count the descriptor takes, so the
  // count is stepped twice here. No counter load falls in either cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_time <= '0;
    end else begin
      start_time <= time_rsp.count[31:0] + START_TIME_LEAD;
    end
  end

  // Search sequencer
  // An accepted engine stop or restart and a counter load end the search like its own STOP.
  assign search_req.go         = req.crest.search_go;
  assign search_req.stop       = req.crest.search_stop || time_rsp.load
      || ((req.stop || req.start) && time_rsp.state == SEQ_RUNNING);
  assign search_req.count      = req.crest.search_count;
  assign search_req.base       = req.crest.search_base;
  assign search_req.win_start  = time_rsp.win_start;
  assign search_req.landed     = time_rsp.landed;
  assign search_req.start_time = start_time;
  assign search_req.staged     = table_rsp.stage_ready;
  assign search_req.report     = crest_report;

  tbx_search #(
      .CFG  (CFG),
      .req_t(search_req_t),
      .rsp_t(search_rsp_t)
  ) u_search (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (search_req),
      .rsp  (search_rsp)
  );

  // Tone table and staging pass
  assign table_req.complete     = req.complete;
  assign table_req.host_en      = req.host_en;
  assign table_req.host_we      = req.host_we;
  assign table_req.table_bank   = req.table_bank;
  assign table_req.table_tone   = req.table_tone;
  assign table_req.host_entry   = req.host_entry;
  assign table_req.active_bank  = active_bank;
  assign table_req.pending_swap = pending_swap;
  assign table_req.stage_bank   = stage_bank;
  assign table_req.stage_start  = cancel || sweep_rsp.pass || search_pass || track_start;
  assign table_req.stage_cancel = sweep_rsp.cancel || (cancel && track_pending);
  assign table_req.stage_track  = track_start || (track_pass && !cancel);
  assign table_req.landed       = time_rsp.landed || track_landed;
  assign table_req.n            = n_pending;
  assign table_req.offset       = sweep_owned ? sweep_rsp.offset : '0;
  assign table_req.pass_offset  = track_status.pass_offset;
  assign table_req.plan         = plan_stage;

  tbx_table #(
      .CFG  (CFG),
      .req_t(table_req_t),
      .rsp_t(table_rsp_t)
  ) u_table (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (table_req),
      .rsp  (table_rsp)
  );

  // Hand pending settings to the sequencer
  // Raise ready in the cycle of the held write, one cycle ahead of pending, so the plan sees the
  // write in its own channel sample. Drop it in the landing cycle, so that a write in the next
  // cycle rises again instead of being taken for the settings that just landed.
  logic settings_write;
  logic settings_ready;

  assign settings_write = settings_req.write_headroom || settings_req.write_control
      || settings_req.write_gain || settings_req.write_phase || settings_req.write_track
      || settings_req.write_capture || settings_req.write_excite;
  assign settings_ready = !time_rsp.settings_landed
      && (settings_rsp.pending || (settings_write && time_rsp.state != SEQ_IDLE));

  // Outputs to the other units
  assign time_req.start          = req.start;
  assign time_req.stop           = req.stop;
  assign time_req.change_ready   = table_rsp.stage_ready && !sweep_rsp.hold && !search_rsp.hold;
  assign time_req.change_new_n   = pending_new_n;
  assign time_req.n_pending      = n_pending;
  assign time_req.settings_ready = settings_ready;
  assign time_req.delay          = req.delay;
  assign time_req.change_track   = track_pending;
  assign time_req.change_off     = off_pending;
  assign time_req.change_cancel  = cancel && track_pending;
  assign time_req.sweep_pending  = sweep_owned ? sweep_rsp.index : '0;
  assign time_req.track_on_next  = settings_rsp.track_written;
  assign time_req.capture_next   = settings_rsp.capture;

  assign stage_wr                = table_rsp.stage_wr;
  assign headroom                = settings_rsp.headroom;
  assign fe_cfg                  = settings_rsp.fe_cfg;

  // Answer the register file
  assign rsp.pending             = pending;
  assign rsp.pending_swap        = pending_swap;
  assign rsp.pending_new_n       = pending_new_n;
  assign rsp.active_bank         = active_bank;
  assign rsp.n_pending           = n_pending;
  assign rsp.clear_busy          = table_rsp.clear_busy;
  assign rsp.bank_busy           = table_rsp.bank_busy;
  assign rsp.read_idle           = table_rsp.read_idle;
  assign rsp.read_done           = table_rsp.read_done;
  assign rsp.read_entry          = table_rsp.read_entry;
  assign rsp.stage_busy          = table_rsp.stage_busy;
  assign rsp.settings_pending    = settings_rsp.pending;
  assign rsp.headroom_written    = settings_rsp.headroom_written;
  assign rsp.fe_written          = settings_rsp.fe_written;
  assign rsp.sweep_running       = sweep_rsp.running;
  assign rsp.sweep_late          = sweep_rsp.late;
  assign rsp.track_written       = settings_rsp.track_written;
  assign rsp.capture_written     = settings_rsp.capture_written;
  assign rsp.off_pending         = off_pending;
  assign rsp.track_pass          = track_pass && table_rsp.stage_busy;
  assign rsp.cancel              = cancel;
  assign rsp.pass_read           = table_rsp.pass_read;
  assign rsp.pass_tone           = table_rsp.pass_tone;
  assign rsp.excite_written      = settings_rsp.excite_written;
  assign rsp.excite_now          = settings_rsp.excite;
  assign rsp.excite_held         = settings_rsp.excite_held;
  assign rsp.plan_active         = plan_active;
  assign rsp.search              = search_rsp;

  // Count the loop as on once its setting is in force and the engine may start
  // A return to OFF then restores the table words even before the first window with the loop on.
  assign rsp.loop_on             = time_rsp.track_on
      || (settings_rsp.track && time_rsp.state != SEQ_IDLE);

`ifndef SYNTHESIS
  // Keep the reset off the sampled signals
  logic checks_off;
  assign checks_off = !rst_n;

  // Changes
  a_ready_while_pending :
  assert property (@(posedge clk) disable iff (checks_off)
      table_rsp.stage_ready |-> pending || track_pending)
  else $error("tbx_change: change ready without a pending change");

  a_landed_when_ready :
  assert property (@(posedge clk) disable iff (checks_off)
      time_rsp.landed |-> table_rsp.stage_ready && !track_pending)
  else $error("tbx_change: landing before staging completed");

  a_track_landed_when_ready :
  assert property (@(posedge clk) disable iff (checks_off)
      track_landed |-> table_rsp.stage_ready)
  else $error("tbx_change: tracking landing before its pass completed");

  a_landings_apart :
  assert property (@(posedge clk) disable iff (checks_off)
      !(time_rsp.landed && time_rsp.track_landed))
  else $error("tbx_change: host and tracking landing in one cycle");

  // Tracking changes and the return to OFF
  a_track_alone :
  assert property (@(posedge clk) disable iff (checks_off) !(pending && track_pending))
  else $error("tbx_change: tracking change pending beside a host change");

  a_track_pass_idle :
  assert property (@(posedge clk) disable iff (checks_off)
      track_start |-> !table_rsp.stage_busy && !table_rsp.stage_ready)
  else $error("tbx_change: tracking pass started over another pass");

  a_no_track_over_host :
  assert property (@(posedge clk) disable iff (checks_off)
      (table_req.stage_start && table_req.stage_track) |-> !pending && !cancel)
  else $error("tbx_change: tracking pass started while a host change is pending");

  a_cancel_tracking_only :
  assert property (@(posedge clk) disable iff (checks_off)
      (table_req.stage_cancel && !sweep_rsp.cancel) |-> track_pending && !pending)
  else $error("tbx_change: staging cancel without a tracking change");

  a_time_cancel_tracking :
  assert property (@(posedge clk) disable iff (checks_off)
      time_req.change_cancel |-> time_req.change_track)
  else $error("tbx_change: cancel sent without a tracking change");

  a_return_is_change :
  assert property (@(posedge clk) disable iff (checks_off)
      off_pending |-> pending && !pending_swap && !pending_new_n)
  else $error("tbx_change: return to OFF pending without a plain pending change");

  a_return_loop_on :
  assert property (@(posedge clk) disable iff (checks_off)
      req.write_return |-> rsp.loop_on && !pending && !sweep_rsp.running)
  else $error("tbx_change: return to OFF while the loop was off or a change was pending");

  a_track_pass_pending :
  assert property (@(posedge clk) disable iff (checks_off) track_pass |-> track_pending)
  else $error("tbx_change: tracking pass without its change");

  // Plans and the search
  a_plan_settled :
  assert property (@(posedge clk) disable iff (checks_off)
      !pending |-> plan_pending == plan_active)
  else $error("tbx_change: pending plan differs from the plan in force with no change pending");

  a_plan_seed_legal :
  assert property (@(posedge clk) disable iff (checks_off)
      plan_pending.seed != '0 && plan_active.seed != '0)
  else $error("tbx_change: plan with seed zero");

  a_search_alone :
  assert property (@(posedge clk) disable iff (checks_off)
      search_rsp.running |-> !sweep_rsp.running && !req.commit && !req.sweep_go)
  else $error("tbx_change: commit, sweep or GO beside a running search");

  a_search_pass_idle :
  assert property (@(posedge clk) disable iff (checks_off)
      search_pass |-> !table_rsp.stage_busy && (!pending || time_rsp.landed)
      && !sweep_rsp.pass && !cancel && !track_start)
  else $error("tbx_change: search pass started over another pass or a pending change");

  // Sweep and settings
  a_sweep_no_commit :
  assert property (@(posedge clk) disable iff (checks_off) req.commit |-> !sweep_rsp.running)
  else $error("tbx_change: commit accepted during a sweep");

  a_pass_idle :
  assert property (@(posedge clk) disable iff (checks_off)
      sweep_rsp.pass |-> !table_rsp.stage_busy && (!pending || time_rsp.landed))
  else $error("tbx_change: sweep step started over a pending change");

  a_landed_at_start :
  assert property (@(posedge clk) disable iff (checks_off)
      (time_rsp.landed || time_rsp.settings_landed) |-> time_rsp.win_start)
  else $error("tbx_change: landing pulse away from a window start");

  a_settings_ready_ahead :
  assert property (@(posedge clk) disable iff (checks_off)
      1'b1 |=> settings_rsp.pending == $past(settings_ready))
  else $error("tbx_change: settings ready differs from the next cycle's pending settings");

  a_pending_n_legal :
  assert property (@(posedge clk) disable iff (checks_off)
      n_pending >= WINDOW_BITS'(N_MIN) && !n_pending[0])
  else $error("tbx_change: illegal pending window length");
`endif

endmodule
