// Time base and window sequencer

module tbx_time
  import tbx_pkg::*;
#(
    // The sequencer does not depend on the tone count.
    /* verilator lint_off UNUSEDPARAM */
    parameter cfg_t CFG   = CFG_PRODUCT,
    /* verilator lint_on UNUSEDPARAM */
    parameter type  req_t = time_req_t,
    parameter type  rsp_t = time_rsp_t
) (
    input  logic        clk,
    input  logic        rst_n,
    input  req_t        req,
    output rsp_t        rsp,
    output tick_t       tick,
    output gen_ctl_t    gen_ctl,
    output desc_push_t  desc_push,
    input  logic        pps,
    input  pps_cfg_t    pps_cfg,
    output pps_status_t pps_status,
    output time_flush_t flush
);

  localparam int unsigned HALF_BITS = TIME_BITS / 2;
  localparam logic [HALF_BITS-1:0] COUNT_STEP = HALF_BITS'(SAMPLES_PER_CYCLE);
  localparam logic [HALF_BITS-1:0] LOW_LAST = ~(COUNT_STEP - 1'b1);
  localparam logic [HALF_BITS-1:0] LOW_BEFORE_WRAP = LOW_LAST - COUNT_STEP;
  localparam int unsigned FIRST_START = 64;
  localparam int unsigned SAMPLE_BITS_EARLY = 7;
  localparam int unsigned GUARD_BITS = 9;
  localparam int unsigned PLAN_LEAD = COMMAND_LEAD - 1;
  localparam logic [SAMPLE_BITS_EARLY-1:0] SAMPLE_SATURATED = '1;
  localparam logic [SAMPLE_BITS_EARLY-1:0] LAST_EARLY_COMMAND =
      SAMPLE_BITS_EARLY'(FIRST_START - COMMAND_LEAD);
  localparam logic [SAMPLE_BITS_EARLY-1:0] FIRST_START_PLAN =
      SAMPLE_BITS_EARLY'(FIRST_START - PLAN_LEAD);
  localparam logic [GUARD_BITS-1:0] GUARD_AFTER_START = GUARD_BITS'(START_GUARD + 1);
  localparam logic [GUARD_BITS-1:0] STOP_AFTER_PLAN = GUARD_BITS'(START_GUARD + PLAN_LEAD);
  localparam int unsigned PPS_START_LEAD = 64;
  localparam int unsigned PPS_WAIT_BITS = 6;
  localparam int unsigned LOAD_STEPS = 3;
  localparam int unsigned HOLD_SPAN = 32;
  localparam int unsigned HOLD_BITS = 9;
  localparam int unsigned SETTLE_CYCLES = 2 * SETTLE_SAMPLES;
  localparam int unsigned SETTLE_BITS = $clog2(SETTLE_CYCLES);
  localparam logic [SETTLE_BITS-1:0] SETTLE_LAST = SETTLE_BITS'(SETTLE_CYCLES - 1);
  localparam logic [PPS_WAIT_BITS-1:0] PPS_PLAN_WAIT = PPS_WAIT_BITS'(PPS_START_LEAD - PLAN_LEAD);
  localparam logic [GUARD_BITS-1:0] GUARD_AFTER_LOAD =
      GUARD_BITS'(PPS_START_LEAD + START_GUARD + 1);

  // One planned generator index on its way to the lanes
  typedef struct packed {
    logic                   run;
    logic                   win_start;
    logic                   land;
    logic                   land_track;
    logic                   land_off;
    logic                   idle_on;
    logic                   settle;
    logic                   finish;
    logic                   abort_win;
    logic                   first;
    logic [WINDOW_BITS-1:0] n;
  } plan_t;

  // Time base
  logic        [        HALF_BITS-1:0] count_low;
  logic        [        HALF_BITS-1:0] count_high;
  logic                                low_wraps;
  logic                                cs_first;
  logic                                parity;

  // Channel samples since reset, saturating
  logic        [SAMPLE_BITS_EARLY-1:0] sample_early;

  // Commands gathered over one channel sample
  logic                                start_held;
  logic                                stop_held;
  logic                                ready_held;
  logic                                ready_seen;
  logic                                ready_rise;
  logic                                settings_held;
  logic                                settings_seen;
  logic                                settings_rise;
  logic                                cancel_held;
  logic                                arm_track;
  logic                                arm_off;

  // Plan state, one index ahead of the command lead
  logic                                plan_open;
  logic        [      WINDOW_BITS-1:0] plan_left;
  logic        [      WINDOW_BITS-1:0] plan_n;
  logic                                plan_stop;
  logic                                plan_defer;
  logic                                plan_arm;
  logic                                plan_settings;
  plan_t                               plan;
  plan_t                               plan_next;
  plan_t                               plan_mid;
  plan_t                               plan_last;
  gen_ctl_t                            present;
  logic                                present_first;
  logic                                stop_planned;

  // Plan decisions for the index being planned
  logic                                plan_start;
  logic                                plan_boundary;
  logic                                plan_stop_now;
  logic                                plan_arm_now;
  logic                                plan_land;
  logic                                plan_cut;
  logic                                plan_land_host;
  logic                                plan_idle_on;
  logic                                plan_settings_now;
  logic                                plan_settle;
  logic        [      WINDOW_BITS-1:0] plan_window;
  logic                                plan_late;

  // Command state seen by the register file
  seq_state_e                          state;
  seq_state_e                          state_next;
  logic        [       GUARD_BITS-1:0] guard;
  logic        [       GUARD_BITS-1:0] guard_next;
  logic        [       GUARD_BITS-1:0] guard_load;
  logic        [       GUARD_BITS-1:0] stop_left;
  logic                                stop_counting;
  logic                                start_allowed;

  // PPS qualifier, armed start and counter load
  logic                                pps_accept;
  pps_status_t                         qualifier;
  logic                                armed;
  logic                                armed_next;
  logic                                take;
  logic        [       LOAD_STEPS-1:0] take_q;
  logic                                loading;
  logic                                load_go;
  logic                                load_next;
  logic                                present_idle;
  logic                                pps_wait;
  logic        [    PPS_WAIT_BITS-1:0] pps_left;
  logic                                pps_plan_now;
  logic        [        HOLD_BITS-1:0] flush_left;
  logic                                loaded;
  logic        [      SETTLE_BITS-1:0] settle_count;
  logic                                settled;

  // Presented state
  logic        [       EPOCH_BITS-1:0] epoch;
  logic        [       EPOCH_BITS-1:0] epoch_inc;
  logic        [      WINDOW_BITS-1:0] n_active;
  logic                                landed;
  logic                                settings_landed;
  logic                                win_start;
  logic        [       SWEEP_BITS-1:0] sweep_active;
  logic                                present_clear;
  logic                                present_settle;
  logic                                present_off;
  logic                                present_idle_on;
  logic                                track_on;
  logic                                track_on_now;
  logic        [ TRACK_COUNT_BITS-1:0] track_count;
  logic                                track_landed;
  capture_tag_t                        capture;
  desc_push_t                          push;

  // Advance the sample counter
  // Step the high half in the cycle after the low half shows its last value. No add is then
  // wider than 32 bits. A load value is a multiple of 16, so it never sits at the last low value.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_low    <= '0;
      count_high   <= '0;
      low_wraps    <= 1'b0;
      cs_first     <= 1'b1;
      parity       <= 1'b0;
      sample_early <= '0;
    end else begin
      if (load_go) begin
        count_low  <= pps_cfg.load_time[HALF_BITS-1:0];
        count_high <= pps_cfg.load_time[TIME_BITS-1:HALF_BITS];
        low_wraps  <= 1'b0;
        cs_first   <= 1'b1;
        parity     <= 1'b0;
      end else begin
        count_low <= count_low + COUNT_STEP;
        low_wraps <= (count_low == LOW_BEFORE_WRAP);
        if (low_wraps) begin
          count_high <= count_high + 1'b1;
        end
        cs_first <= !cs_first;
        if (!cs_first) begin
          parity <= !parity;
        end
      end
      if (!cs_first && sample_early != SAMPLE_SATURATED) begin
        sample_early <= sample_early + 1'b1;
      end
    end
  end

  assign tick.count    = {count_high, count_low};
  assign tick.cs_first = cs_first;
  assign tick.parity   = parity;
  assign tick.load     = loaded;
  assign tick.settled  = settled;

  // Mark the first cycle on a loaded count and count out the settling time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded       <= 1'b0;
      settle_count <= '0;
      settled      <= 1'b0;
    end else begin
      loaded <= load_go;
      if (load_go) begin
        settle_count <= '0;
        settled      <= 1'b0;
      end else if (!settled) begin
        settle_count <= settle_count + 1'b1;
        settled      <= settle_count == SETTLE_LAST;
      end
    end
  end

  // Gather commands and the rise of change_ready
  assign ready_rise = req.change_ready && !ready_seen;
  assign settings_rise = req.settings_ready && !settings_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_held <= 1'b0;
      stop_held <= 1'b0;
      ready_held <= 1'b0;
      ready_seen <= 1'b0;
      settings_held <= 1'b0;
      settings_seen <= 1'b0;
      cancel_held <= 1'b0;
    end else begin
      start_held <= (start_held && !cs_first) || req.start;
      stop_held <= (stop_held && !cs_first) || (req.stop && state == SEQ_RUNNING);
      ready_held <= (ready_held && !cs_first) || ready_rise;
      ready_seen <= req.change_ready;
      settings_held <= (settings_held && !cs_first) || settings_rise;
      settings_seen <= req.settings_ready;
      cancel_held <= (cancel_held && !cs_first) || req.change_cancel;
    end
  end

  // Note the kind of the change whose staging pass has completed
  // Only one change is in flight at a time, because a commit or the return to OFF cancels a
  // tracking change and no tracking pass is asked for while a host change is pending.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_track <= 1'b0;
      arm_off   <= 1'b0;
    end else if (ready_rise) begin
      arm_track <= req.change_track;
      arm_off   <= req.change_off;
    end
  end

  // Plan the index three channel samples ahead
  // The plan step runs in the first cycle of channel sample m for index m + 3, so it sees every
  // command of channel sample m - 1, whose decision index that is.
  assign plan_late = (sample_early >= FIRST_START_PLAN);
  assign pps_plan_now = pps_wait && (pps_left == '0);
  assign plan_start = (start_held && plan_late) || (plan_defer && sample_early == FIRST_START_PLAN)
      || pps_plan_now;
  assign plan_boundary = plan_open && (plan_left == '0);
  assign plan_stop_now = plan_stop || stop_held;
  assign plan_cut = cancel_held && arm_track;
  assign plan_arm_now = (plan_arm || ready_held) && !plan_cut;
  assign plan_land = plan_arm_now && (plan_start || (plan_boundary && !plan_stop_now));
  assign plan_land_host = plan_land && !arm_track;
  assign plan_settings_now = plan_settings || settings_held;
  assign plan_settle = plan_settings_now && (plan_start || (plan_boundary && !plan_stop_now));
  assign plan_window = (plan_land_host && req.change_new_n) ? req.n_pending : plan_n;

  // Note whether a start from idle turns the loop on
  // Only a mode written while idle reaches it, and that write came before the start command.
  assign plan_idle_on = req.track_on_next && plan_start && !plan_open;

  always_comb begin
    plan_next   = '0;
    plan_next.n = plan_window;
    if (plan_start) begin
      plan_next.run        = 1'b1;
      plan_next.win_start  = 1'b1;
      plan_next.land       = plan_land;
      plan_next.land_track = plan_land && arm_track;
      plan_next.land_off   = plan_land_host && arm_off;
      plan_next.idle_on    = plan_idle_on;
      plan_next.settle     = plan_settle;
      plan_next.finish     = plan_boundary;
      plan_next.abort_win  = plan_open && !plan_boundary;
      plan_next.first      = 1'b1;
    end else if (plan_boundary && plan_stop_now) begin
      plan_next.finish = 1'b1;
    end else if (plan_boundary) begin
      plan_next.run        = 1'b1;
      plan_next.win_start  = 1'b1;
      plan_next.land       = plan_land;
      plan_next.land_track = plan_land && arm_track;
      plan_next.land_off   = plan_land_host && arm_off;
      plan_next.settle     = plan_settle;
      plan_next.finish     = 1'b1;
      plan_next.first      = plan_land_host || plan_settle;
    end else begin
      plan_next.run = plan_open;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_open     <= 1'b0;
      plan_left     <= '0;
      plan_n        <= WINDOW_BITS'(N_RESET);
      plan_stop     <= 1'b0;
      plan_defer    <= 1'b0;
      plan_arm      <= 1'b0;
      plan_settings <= 1'b0;
      stop_planned  <= 1'b0;
      plan          <= '0;
      plan_mid      <= '0;
      plan_last     <= '0;
    end else if (load_go) begin
      // Drop every plan not yet presented, and keep what it would have landed for the PPS start
      // A tracking change whose pass a commit has abandoned is not kept.
      plan_open <= 1'b0;
      plan_left <= '0;
      plan_stop <= (state_next == SEQ_STOPPING);
      plan_defer <= 1'b0;
      plan_arm <= (plan_arm || ready_held || plan.land || plan_mid.land || plan_last.land)
          && !(arm_track && !req.change_ready);
      plan_settings <= plan_settings || settings_held || plan.settle || plan_mid.settle
          || plan_last.settle;
      stop_planned <= 1'b0;
      plan <= '0;
      plan_mid <= '0;
      plan_last <= '0;
    end else begin
      stop_planned <= 1'b0;
      if (cs_first) begin
        plan_open <= plan_next.run;
        plan_n    <= plan_window;
        plan_arm  <= plan_arm_now && !plan_land;
        plan_settings <= plan_settings_now && !plan_settle;
        if (plan_next.win_start) begin
          plan_left <= plan_window - 1'b1;
        end else if (plan_open) begin
          plan_left <= plan_left - 1'b1;
        end
        if (start_held && !plan_late) begin
          plan_defer <= 1'b1;
        end else if (plan_start) begin
          plan_defer <= 1'b0;
        end
        if (plan_boundary && plan_stop_now && !plan_start) begin
          plan_stop    <= 1'b0;
          stop_planned <= 1'b1;
        end else begin
          plan_stop <= plan_stop_now;
        end
        plan      <= plan_next;
        plan_mid  <= plan;
        plan_last <= plan_mid;
      end
    end
  end

  // Present the plan for index g in both cycles of channel sample g
  // Once a pulse has taken an armed start, indices not yet reported to the register file are
  // presented as idle, so no landing is reported that the lanes never see.
  assign present_idle = take_q[1] || take_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present         <= '0;
      present_first   <= 1'b0;
      epoch           <= '0;
      epoch_inc       <= EPOCH_BITS'(1);
      n_active        <= WINDOW_BITS'(N_RESET);
      landed          <= 1'b0;
      settings_landed <= 1'b0;
      win_start       <= 1'b0;
      sweep_active    <= '0;
      present_clear   <= 1'b0;
      present_settle  <= 1'b0;
      present_off     <= 1'b0;
      present_idle_on <= 1'b0;
      track_count     <= '0;
      track_landed    <= 1'b0;
      capture         <= '0;
    end else begin
      epoch_inc       <= epoch + 1'b1;
      landed          <= cs_first && plan_mid.land && !plan_mid.land_track && !loading;
      settings_landed <= cs_first && plan_mid.settle && !loading;
      win_start       <= cs_first && plan_mid.win_start && !loading;
      track_landed    <= !cs_first && !present_idle && !load_go && plan_last.land_track;
      if (load_go) begin
        present         <= '0;
        present_first   <= 1'b0;
        present_clear   <= 1'b0;
        present_settle  <= 1'b0;
        present_off     <= 1'b0;
        present_idle_on <= 1'b0;
      end else if (!cs_first && present_idle) begin
        present         <= '0;
        present_first   <= 1'b0;
        present_clear   <= 1'b0;
        present_settle  <= 1'b0;
        present_off     <= 1'b0;
        present_idle_on <= 1'b0;
      end else if (!cs_first) begin
        present.track_land       <= plan_last.land_track;
        present.run              <= plan_last.run;
        present.win_start        <= plan_last.win_start;
        present.land             <= plan_last.land;
        present.marker.clip      <= 1'b0;
        present.marker.abort_win <= plan_last.abort_win;
        present.marker.start     <= plan_last.win_start;
        present.marker.finish    <= plan_last.finish;
        present_first            <= plan_last.first;
        present_clear            <= plan_last.land && !plan_last.land_track;
        present_settle           <= plan_last.settle;
        present_off              <= plan_last.land_off;
        present_idle_on          <= plan_last.idle_on;
        if (plan_last.land && !plan_last.land_track) begin
          sweep_active <= req.sweep_pending;
        end
        if (plan_last.win_start) begin
          n_active <= plan_last.n;
          capture  <= req.capture_next;
          if (plan_last.first) begin
            epoch <= epoch_inc;
          end
          if (plan_last.land_track) begin
            track_count <= track_count + 1'b1;
          end
        end
      end
    end
  end

  assign gen_ctl = present;

  // Set the loop state in the first cycle of a start
  // Settings that land at the start take the mode as written up to the cycle before, which the
  // register file shows from this cycle, so the state is formed here and not with the plan.
  always_comb begin
    track_on_now = track_on;
    if (cs_first && present.win_start) begin
      if (present_off) begin
        track_on_now = 1'b0;
      end else if ((present_settle && req.track_on_next) || present_idle_on) begin
        track_on_now = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_on <= 1'b0;
    end else begin
      track_on <= track_on_now;
    end
  end

  // Push the descriptor in the second cycle of the start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push <= '0;
    end else begin
      push.push <= cs_first && present.win_start;
      if (cs_first && present.win_start) begin
        push.desc.epoch     <= epoch;
        push.desc.n         <= n_active;
        push.desc.timestamp <= tick.count;
        push.desc.sweep     <= sweep_active;
        push.desc.first     <= present_first;
        push.desc.tag       <= '{
            track: track_on_now,
            count: track_count,
            land: present.track_land,
            clear: present_clear
        };
        push.desc.capture   <= capture;
      end
    end
  end

  assign desc_push = push;

  // Guard a start until its marker has left the reference delay
  // A start while the first start after reset is still deferred waits for that start instead.
  always_comb begin
    if (sample_early < LAST_EARLY_COMMAND) begin
      guard_load = GUARD_BITS'(FIRST_START) - GUARD_BITS'(sample_early) + GUARD_BITS'(req.delay)
          + GUARD_AFTER_START;
    end else begin
      guard_load = GUARD_BITS'(COMMAND_LEAD) + GUARD_BITS'(req.delay) + GUARD_AFTER_START;
    end
  end

  always_comb begin
    state_next = state;
    guard_next = guard;
    if (!cs_first && guard != '0) begin
      guard_next = guard - 1'b1;
    end
    if (load_go) begin
      guard_next = GUARD_BITS'(req.delay) + GUARD_AFTER_LOAD;
    end
    if (take) begin
      state_next = SEQ_RUNNING;
    end else if (req.start) begin
      state_next = SEQ_RUNNING;
      guard_next = cs_first ? guard_load : guard_load - 1'b1;
    end else if (req.stop && state == SEQ_RUNNING) begin
      state_next = SEQ_STOPPING;
    end else if (!cs_first && stop_counting && stop_left == GUARD_BITS'(1)) begin
      state_next = SEQ_IDLE;
    end
  end

  // Count the stopping tail down to demodulator index b + D + 3
  // The count is loaded in channel sample b - 2, after the plan step for boundary b.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= SEQ_IDLE;
      guard         <= '0;
      stop_left     <= '0;
      stop_counting <= 1'b0;
      start_allowed <= 1'b1;
    end else begin
      state <= state_next;
      guard <= guard_next;
      start_allowed <= (state_next != SEQ_STOPPING) && (guard_next == '0) && !armed_next
          && !load_next;
      if (load_go) begin
        stop_counting <= 1'b0;
        stop_left     <= '0;
      end else if (stop_planned) begin
        stop_counting <= 1'b1;
        stop_left     <= GUARD_BITS'(req.delay) + STOP_AFTER_PLAN;
      end else if (!cs_first && stop_counting) begin
        stop_left <= stop_left - 1'b1;
        if (stop_left == GUARD_BITS'(1)) begin
          stop_counting <= 1'b0;
        end
      end
    end
  end

  assign rsp.state           = state;
  assign rsp.start_allowed   = start_allowed;
  assign rsp.win_start       = win_start;
  assign rsp.landed          = landed;
  assign rsp.settings_landed = settings_landed;
  assign rsp.sweep_active    = sweep_active;
  assign rsp.epoch           = epoch;
  assign rsp.n_active        = n_active;
  assign rsp.count           = tick.count;
  assign rsp.track_landed    = track_landed;
  assign rsp.track_on        = track_on_now;
  assign rsp.capture         = capture;
  assign rsp.load            = loaded;

  // Qualify the pulses
  tbx_pps #(
      .CFG       (CFG),
      .req_t     (pps_cfg_t),
      .rsp_t     (pps_status_t),
      .LOAD_STEPS(LOAD_STEPS)
  ) u_pps (
      .clk   (clk),
      .rst_n (rst_n),
      .pps   (pps),
      .cfg   (pps_cfg),
      .count (tick.count),
      .load  (load_go),
      .accept(pps_accept),
      .status(qualifier)
  );

  // Arm a start and take it at the next qualified pulse
  // A disarm or a stop in the cycle of the pulse wins, so the start is cancelled. The start stays
  // armed until the load, which keeps the start gate and the load time off the pulse decision.
  assign take = armed && !loading && pps_accept && !pps_cfg.disarm && !req.stop;

  always_comb begin
    armed_next = armed;
    if (pps_cfg.arm) begin
      armed_next = 1'b1;
    end else if (load_go || ((pps_cfg.disarm || req.stop) && !loading)) begin
      armed_next = 1'b0;
    end
  end

  // Load the counter in the fourth cycle after the deciding cycle of the pulse
  assign loading   = take_q != '0;
  assign load_go   = take_q[LOAD_STEPS-1];
  assign load_next = take_q[LOAD_STEPS-2:0] != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed  <= 1'b0;
      take_q <= '0;
    end else begin
      armed  <= armed_next;
      take_q <= {take_q[LOAD_STEPS-2:0], take};
    end
  end

  // Plan the PPS start PPS_START_LEAD channel samples after the load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_wait <= 1'b0;
      pps_left <= '0;
    end else if (load_go) begin
      pps_wait <= 1'b1;
      pps_left <= PPS_PLAN_WAIT;
    end else if (cs_first && pps_wait) begin
      pps_wait <= !pps_plan_now;
      pps_left <= pps_left - 1'b1;
    end
  end

  // Discard the windows in flight and hold the sideband off until the old markers are gone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_left <= '0;
    end else begin
      if (load_go) begin
        flush_left <= HOLD_BITS'(req.delay) + HOLD_BITS'(HOLD_SPAN);
      end else if (cs_first && flush_left != '0) begin
        flush_left <= flush_left - 1'b1;
      end
    end
  end

  assign flush.load    = load_go;
  assign flush.discard = loaded;
  assign flush.hold    = flush_left != '0;

  always_comb begin
    pps_status       = qualifier;
    pps_status.armed = armed;
  end

`ifndef SYNTHESIS
  // Keep the reset off the sampled signals
  logic checks_off;
  assign checks_off = !rst_n;

  // Commands only when allowed
  a_start_allowed :
  assert property (@(posedge clk) disable iff (checks_off) req.start |-> start_allowed)
  else $error("tbx_time: start while not allowed");

  a_start_stop_apart :
  assert property (@(posedge clk) disable iff (checks_off) !(req.start && req.stop))
  else $error("tbx_time: start and stop together");

  // Markers
  a_abort_with_start :
  assert property (@(posedge clk) disable iff (checks_off)
      gen_ctl.marker.abort_win |-> gen_ctl.marker.start)
  else $error("tbx_time: abort without start");

  a_abort_not_finish :
  assert property (@(posedge clk) disable iff (checks_off)
      !(gen_ctl.marker.abort_win && gen_ctl.marker.finish))
  else $error("tbx_time: abort and finish together");

  a_start_runs :
  assert property (@(posedge clk) disable iff (checks_off) gen_ctl.win_start |-> gen_ctl.run)
  else $error("tbx_time: start without run");

  a_land_at_start :
  assert property (@(posedge clk) disable iff (checks_off) gen_ctl.land |-> gen_ctl.win_start)
  else $error("tbx_time: landing away from a start");

  a_finish_alone_stops :
  assert property (@(posedge clk) disable iff (checks_off)
      (gen_ctl.marker.finish && !gen_ctl.marker.start) |-> !gen_ctl.run)
  else $error("tbx_time: stop that keeps running");

  a_clip_clear :
  assert property (@(posedge clk) disable iff (checks_off) !gen_ctl.marker.clip)
  else $error("tbx_time: clip marker set");

  // One control word per channel sample
  a_control_steady :
  assert property (@(posedge clk) disable iff (checks_off) !cs_first |-> (gen_ctl == $past(
      gen_ctl
  )))
  else $error("tbx_time: control changed inside a channel sample");

  // Open and close windows only at markers
  a_run_continues :
  assert property (@(posedge clk) disable iff (checks_off) (cs_first && $past(
      gen_ctl.run
  ) && !gen_ctl.marker.finish && !gen_ctl.marker.abort_win && !loading && !$past(
      load_go
  )) |-> gen_ctl.run)
  else $error("tbx_time: window closed without a marker");

  a_open_needs_start :
  assert property (@(posedge clk) disable iff (checks_off) (cs_first && !$past(
      gen_ctl.run
  ) && gen_ctl.run) |-> gen_ctl.win_start)
  else $error("tbx_time: window opened without a start");

  // Descriptors follow starts
  a_push_after_start :
  assert property (@(posedge clk) disable iff (checks_off) desc_push.push |-> $past(
      gen_ctl.win_start
  ))
  else $error("tbx_time: descriptor without a start");

  a_push_once :
  assert property (@(posedge clk) disable iff (checks_off) desc_push.push |=> !desc_push.push)
  else $error("tbx_time: descriptor pushed twice");

  a_settle_at_start :
  assert property (@(posedge clk) disable iff (checks_off) plan_last.settle |-> plan_last.win_start)
  else $error("tbx_time: settings landing away from a start");

  a_landed_pulse :
  assert property (@(posedge clk) disable iff (checks_off) landed |=> !landed)
  else $error("tbx_time: landed held");

  a_stopping_not_running :
  assert property (@(posedge clk) disable iff (checks_off)
      (state == SEQ_STOPPING) |-> !start_allowed)
  else $error("tbx_time: start allowed while stopping");

  a_state_legal :
  assert property (@(posedge clk) disable iff (checks_off) state != 2'd3)
  else $error("tbx_time: illegal state");

  a_counter_step :
  assert property (@(posedge clk) disable iff (checks_off) (tick.count != '0 && !$past(
      load_go
  )) |-> (tick.count == $past(
      tick.count
  ) + TIME_BITS'(SAMPLES_PER_CYCLE)))
  else $error("tbx_time: counter step");

  a_counter_load :
  assert property (@(posedge clk) disable iff (checks_off) load_go |=> (tick.count == $past(
      pps_cfg.load_time
  )) && (tick.count[3:0] == '0))
  else $error("tbx_time: counter load");

  // Armed start
  a_take_armed :
  assert property (@(posedge clk) disable iff (checks_off) take |-> armed && !loading && !load_go)
  else $error("tbx_time: start taken while not armed");

  a_armed_blocks_start :
  assert property (@(posedge clk) disable iff (checks_off) (armed || loading) |-> !start_allowed)
  else $error("tbx_time: start allowed while a PPS start is armed or loading");

  a_arm_when_allowed :
  assert property (@(posedge clk) disable iff (checks_off) pps_cfg.arm |-> start_allowed)
  else $error("tbx_time: arm while a start is not allowed");

  a_load_idle :
  assert property (@(posedge clk) disable iff (checks_off) load_go |=> !gen_ctl.run)
  else $error("tbx_time: generator running after a load");

  a_load_no_push :
  assert property (@(posedge clk) disable iff (checks_off) load_go |=> !desc_push.push)
  else $error("tbx_time: descriptor pushed in the load cycle");

  a_load_after_take :
  assert property (@(posedge clk) disable iff (checks_off) take |-> ##LOAD_STEPS load_go)
  else $error("tbx_time: load not LOAD_STEPS cycles after the pulse decision");

  // Settle SETTLE_SAMPLES channel samples after reset or the last load
  logic [TIME_BITS-1:0] settle_origin;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_origin <= '0;
    end else if (tick.load) begin
      settle_origin <= tick.count;
    end
  end

  a_settle_falls_at_load :
  assert property (@(posedge clk) disable iff (checks_off) $fell(tick.settled) |-> tick.load)
  else $error("tbx_time: settled cleared away from a load");

  a_settle_span :
  assert property (@(posedge clk) disable iff (checks_off) $rose(tick.settled) |->
      tick.count == settle_origin + TIME_BITS'(DECIMATION * SETTLE_SAMPLES))
  else $error("tbx_time: settled away from SETTLE_SAMPLES channel samples after reset or a load");

  a_load_not_stopping :
  assert property (@(posedge clk) disable iff (checks_off) take |-> !stop_counting)
  else $error("tbx_time: PPS start taken while stopping");

  a_epoch_step :
  assert property (@(posedge clk) disable iff (checks_off) (epoch != $past(
      epoch
  )) |-> (epoch == $past(
      epoch
  ) + 1'b1))
  else $error("tbx_time: epoch stepped by other than one");

  // Tracking landings
  a_track_land_no_epoch :
  assert property (@(posedge clk) disable iff (checks_off)
      (cs_first && plan_boundary && !plan_start && !plan_stop_now && plan_land && arm_track)
      |-> plan_next.first == plan_settle)
  else $error("tbx_time: tracking landing set first-of-epoch");

  a_track_land_keeps_epoch :
  assert property (@(posedge clk) disable iff (checks_off)
      (track_landed && !present_first) |-> $stable(epoch) && $stable(n_active)
      && $stable(sweep_active))
  else $error("tbx_time: tracking landing changed the epoch, N or the sweep index");

  a_track_land_not_host :
  assert property (@(posedge clk) disable iff (checks_off)
      gen_ctl.track_land |-> gen_ctl.land && !present_clear)
  else $error("tbx_time: tracking landing marked as a host landing");

  a_count_at_track_landing :
  assert property (@(posedge clk) disable iff (checks_off)
      (track_count != $past(track_count)) || track_landed |->
      track_landed && gen_ctl.track_land && track_count == $past(track_count) + 1'b1)
  else $error("tbx_time: tracking-landing count stepped away from a tracking landing");

  a_track_landed_pulse :
  assert property (@(posedge clk) disable iff (checks_off) track_landed |-> tick.cs_first)
  else $error("tbx_time: tracking landing outside the first cycle of its channel sample");

  a_loop_off_at_return :
  assert property (@(posedge clk) disable iff (checks_off)
      (track_on && !track_on_now) |-> cs_first && gen_ctl.win_start && gen_ctl.land
      && present_clear)
  else $error("tbx_time: loop turned off away from the landing of the return to OFF");

  a_loop_on_at_start :
  assert property (@(posedge clk) disable iff (checks_off)
      (!track_on && track_on_now) |-> cs_first && gen_ctl.win_start && !present_off)
  else $error("tbx_time: loop turned on away from a window start");

  // No tracking landing at the decision index of a cancel or later
  // A counter load moves the scale, so every start after it counts as later. The host landing of
  // the commit or the return to OFF ends the watch, since no tracking change is asked for before.
  logic                   cut_valid;
  logic [TIME_BITS-4:0]   cut_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_valid <= 1'b0;
      cut_index <= '0;
    end else begin
      if (req.change_cancel) begin
        cut_valid <= 1'b1;
      end else if (landed) begin
        cut_valid <= 1'b0;
      end
      if (load_go) begin
        cut_index <= '0;
      end else if (req.change_cancel) begin
        cut_index <= tick.count[TIME_BITS-1:3] + (TIME_BITS - 3)'(COMMAND_LEAD);
      end
    end
  end

  a_no_track_landing_after_cancel :
  assert property (@(posedge clk) disable iff (checks_off)
      (track_landed && cut_valid) |-> tick.count[TIME_BITS-1:3] < cut_index)
  else $error("tbx_time: tracking landing at or after the decision index of a cancel");

  a_change_kind :
  assert property (@(posedge clk) disable iff (checks_off)
      req.change_ready |-> !(req.change_track && req.change_off))
  else $error("tbx_time: change both a tracking change and the return to OFF");

  a_phase_from_count :
  assert property (@(posedge clk) disable iff (checks_off)
      (tick.cs_first == !tick.count[2]) && (tick.parity == tick.count[3]))
  else $error("tbx_time: channel-sample phase off the counter");
`endif

endmodule
