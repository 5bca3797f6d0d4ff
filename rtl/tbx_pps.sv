// PPS qualifier

module tbx_pps
  import tbx_pkg::*;
#(
    // The qualifier does not depend on the tone count.
    /* verilator lint_off UNUSEDPARAM */
    parameter cfg_t CFG   = CFG_PRODUCT,
    /* verilator lint_on UNUSEDPARAM */
    parameter type  req_t = pps_cfg_t,
    parameter type  rsp_t = pps_status_t,
    // Cycles from the one after a start pulse's decision to the first on the loaded count
    parameter int unsigned LOAD_STEPS = 3
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 pps,
    // Arm, disarm and the load time are handled by the sequencer.
    /* verilator lint_off UNUSEDSIGNAL */
    input  req_t                 cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [TIME_BITS-1:0] count,
    input  logic                 load,
    output logic                 accept,
    output rsp_t                 status
);

  // E - C as a signed distance, wide enough for a full period plus the longest pulse
  localparam int unsigned DIST_BITS = 34;
  localparam int unsigned WIDTH_BITS = 16;
  localparam int unsigned MISS_BITS = 8;
  localparam logic signed [DIST_BITS-1:0] STEP = DIST_BITS'(SAMPLES_PER_CYCLE);
  localparam logic signed [DIST_BITS-1:0] LOAD_LAG = DIST_BITS'(LOAD_STEPS * SAMPLES_PER_CYCLE);

  localparam int unsigned PART_BITS = 12;
  localparam int unsigned MID_BITS = 11;
  localparam int unsigned TOP_BITS = DIST_BITS - PART_BITS - MID_BITS;

  localparam int unsigned THRESHOLDS = 4;

  typedef logic signed [DIST_BITS-1:0] dist_t;

  // Input capture
  logic                   pps_q;
  logic                   pps_prev;

  // Settings, registered in four steps so every threshold is a flop and no add has three inputs
  logic                   width_one;
  logic  [WIDTH_BITS-1:0] width_less;
  dist_t                  period;
  dist_t                  period_less;
  (* keep *)
  dist_t                  period_not_miss_upper;
  (* keep *)
  dist_t                  period_not_miss_below;
  (* keep *)
  dist_t                  period_not_owed_upper;
  (* keep *)
  dist_t                  period_not_owed_below;
  dist_t                  tolerance;
  dist_t                  tolerance_neg;
  dist_t                  after_qualify;
  dist_t                  after_load;
  dist_t                  step_upper;
  dist_t                  step_below;
  dist_t                  miss_upper;
  dist_t                  miss_below;
  dist_t                  owed_upper;
  dist_t                  owed_below;
  logic                   load_upper;
  logic                   load_below;
  dist_t                  threshold_base        [THRESHOLDS];
  dist_t                  threshold_period_not  [THRESHOLDS];
  dist_t                  threshold_sum         [THRESHOLDS];
  logic                   qualify_upper;
  logic                   qualify_below;

  // Qualifier state
  logic                   locked;
  logic  [ MISS_BITS-1:0] misses;
  dist_t                  distance;
  dist_t                  distance_held;
  logic                   owed;
  logic                   upper_ok;
  logic                   below;
  logic                   tracking;
  logic                   window_held;
  logic  [WIDTH_BITS-1:0] width_left;
  logic  [ TIME_BITS-1:0] pulse_time;
  logic  [ TIME_BITS-1:0] capture;

  // Decisions of this cycle
  logic                   rise;
  logic                   in_window;
  logic                   window_at_rise;
  logic                   decide;
  logic                   outside;
  logic                   runt;
  logic                   claim;
  logic                   miss;
  logic                   miss_last;
  (* keep *)
  logic                   rise_wide;
  (* keep *)
  logic                   accept_wide;

  // Events, one cycle after their decision
  logic                   qualified_event;
  logic                   runt_event;
  logic                   outside_event;
  logic                   missing_event;
  logic                   reacquire_event;

  // Add in three parts, the upper two formed for both carries, so no carry runs through all bits
  function automatic dist_t add_parts(dist_t a, dist_t b, logic carry);
    logic [ PART_BITS:0] low;
    logic [  MID_BITS:0] mid_zero;
    logic [  MID_BITS:0] mid_one;
    logic [TOP_BITS-1:0] top_zero;
    logic [TOP_BITS-1:0] top_one;
    logic                mid_carry;
    low       = {1'b0, a[PART_BITS-1:0]} + {1'b0, b[PART_BITS-1:0]} + (PART_BITS + 1)'(carry);
    mid_zero  = {1'b0, a[PART_BITS+:MID_BITS]} + {1'b0, b[PART_BITS+:MID_BITS]};
    mid_one   = {1'b0, a[PART_BITS+:MID_BITS]} + {1'b0, b[PART_BITS+:MID_BITS]} + 1'b1;
    top_zero  = a[DIST_BITS-1-:TOP_BITS] + b[DIST_BITS-1-:TOP_BITS];
    top_one   = a[DIST_BITS-1-:TOP_BITS] + b[DIST_BITS-1-:TOP_BITS] + 1'b1;
    mid_carry = low[PART_BITS] ? mid_one[MID_BITS] : mid_zero[MID_BITS];
    return {
      mid_carry ? top_one : top_zero,
      low[PART_BITS] ? mid_one[MID_BITS-1:0] : mid_zero[MID_BITS-1:0],
      low[PART_BITS-1:0]
    };
  endfunction

  // Subtract the period from each threshold base
  // The halves of the carry-select split sit on kept nets so that synthesis cannot fold the
  // two upper sums back into one adder behind the low carry.
  assign threshold_base = '{step_upper, step_below, miss_upper, miss_below};
  assign threshold_period_not = '{
          period_not_miss_upper,
          period_not_miss_below,
          period_not_owed_upper,
          period_not_owed_below
      };

  for (genvar index = 0; index < THRESHOLDS; index++) begin : g_threshold
    (* keep *)
    logic [PART_BITS:0] low;
    (* keep *)
    logic [MID_BITS:0] mid_zero;
    (* keep *)
    logic [MID_BITS:0] mid_one;
    (* keep *)
    logic [TOP_BITS-1:0] top_zero;
    (* keep *)
    logic [TOP_BITS-1:0] top_one;
    logic mid_carry;

    assign low = {1'b0, threshold_base[index][PART_BITS-1:0]}
        + {1'b0, threshold_period_not[index][PART_BITS-1:0]} + (PART_BITS + 1)'(1);
    assign mid_zero = {1'b0, threshold_base[index][PART_BITS+:MID_BITS]}
        + {1'b0, threshold_period_not[index][PART_BITS+:MID_BITS]};
    assign mid_one = {1'b0, threshold_base[index][PART_BITS+:MID_BITS]}
        + {1'b0, threshold_period_not[index][PART_BITS+:MID_BITS]} + (MID_BITS + 1)'(1);
    assign top_zero = threshold_base[index][DIST_BITS-1-:TOP_BITS]
        + threshold_period_not[index][DIST_BITS-1-:TOP_BITS];
    assign top_one = threshold_base[index][DIST_BITS-1-:TOP_BITS]
        + threshold_period_not[index][DIST_BITS-1-:TOP_BITS] + TOP_BITS'(1);
    assign mid_carry = low[PART_BITS] ? mid_one[MID_BITS] : mid_zero[MID_BITS];
    assign threshold_sum[index] = {
      mid_carry ? top_one : top_zero,
      low[PART_BITS] ? mid_one[MID_BITS-1:0] : mid_zero[MID_BITS-1:0],
      low[PART_BITS-1:0]
    };
  end

  // Capture the input in one flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_q    <= 1'b0;
      pps_prev <= 1'b0;
    end else begin
      pps_q    <= pps;
      pps_prev <= pps_q;
    end
  end

  // Derive the thresholds from the settings
  // Each threshold adder takes its own kept copy of the period, inverted, to keep the fan-out
  // of the period register off the adder inputs. Every copy equals ~period in every cycle.
  // The settings only change while PPS is disabled, and the enable write lands at least two
  // cycles after the last of them. The first pulse can then use the second step, the third is
  // needed only after a lock and the fourth only after two misses in a row. A load comes at
  // least three cycles after a lock, so the distance after a load may take the third step.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      width_one             <= 1'b1;
      width_less            <= '0;
      period                <= '0;
      period_less           <= '0;
      period_not_miss_upper <= '1;
      period_not_miss_below <= '1;
      period_not_owed_upper <= '1;
      period_not_owed_below <= '1;
      tolerance             <= '0;
      tolerance_neg         <= '0;
      after_qualify         <= '0;
      after_load            <= '0;
      step_upper            <= '0;
      step_below            <= '0;
      miss_upper            <= '0;
      miss_below            <= '0;
      owed_upper            <= '0;
      owed_below            <= '0;
      load_upper            <= 1'b0;
      load_below            <= 1'b0;
      qualify_upper         <= 1'b0;
      qualify_below         <= 1'b0;
    end else begin
      width_one <= (cfg.min_width <= WIDTH_BITS'(1));
      width_less <= cfg.min_width - 1'b1;
      period <= DIST_BITS'(cfg.period);
      period_less <= add_parts(DIST_BITS'(cfg.period), -STEP, 1'b0);
      period_not_miss_upper <= ~DIST_BITS'(cfg.period);
      period_not_miss_below <= ~DIST_BITS'(cfg.period);
      period_not_owed_upper <= ~DIST_BITS'(cfg.period);
      period_not_owed_below <= ~DIST_BITS'(cfg.period);
      tolerance <= DIST_BITS'(cfg.tolerance);
      tolerance_neg <= -DIST_BITS'(cfg.tolerance);
      after_qualify <= add_parts(
          DIST_BITS'(cfg.period),
          ~(cfg.min_width == '0 ? STEP : DIST_BITS'({cfg.min_width, 2'b00})),
          1'b1
      );
      after_load <= add_parts(after_qualify, -LOAD_LAG, 1'b0);
      step_upper <= add_parts(tolerance, STEP, 1'b0);
      step_below <= add_parts(tolerance_neg, STEP, 1'b0);
      miss_upper <= threshold_sum[0];
      miss_below <= threshold_sum[1];
      owed_upper <= threshold_sum[2];
      owed_below <= threshold_sum[3];
      load_upper <= (after_load <= tolerance);
      load_below <= (after_load < tolerance_neg);
      qualify_upper <= (after_qualify <= tolerance);
      qualify_below <= (after_qualify < tolerance_neg);
    end
  end

  // Decide this cycle
  assign rise = cfg.enable && pps_q && !pps_prev;
  assign in_window = upper_ok && !below;
  assign window_at_rise = rise ? in_window : window_held;
  assign decide = cfg.enable && pps_q && (rise ? width_one : tracking && width_left == 1);
  assign accept = decide && (!locked || window_at_rise);
  assign outside = decide && locked && !window_at_rise;
  assign runt = cfg.enable && tracking && !pps_q;
  assign claim = pps_q && (rise || tracking) && window_at_rise;
  assign miss = cfg.enable && locked && below && !claim;
  assign miss_last = (cfg.miss_limit != '0) && (misses >= cfg.miss_limit - 1'b1);

  // Repeat the rise and accept terms for the wide registers
  // The copies carry the load of the count capture and the distance so that the accept output
  // to the start sequencer keeps a small fan-out. Both equal their originals in every cycle.
  assign rise_wide = cfg.enable && pps_q && !pps_prev;
  assign accept_wide = cfg.enable && pps_q && (rise_wide ? width_one : tracking && width_left == 1)
      && (!locked || (rise_wide ? in_window : window_held));

  // Measure the pulse
  // A load drops a pulse still being measured, because its time belongs to the old count.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking    <= 1'b0;
      window_held <= 1'b0;
      width_left  <= '0;
      pulse_time  <= '0;
    end else begin
      if (rise_wide) begin
        pulse_time  <= count;
        window_held <= in_window;
        width_left  <= width_less;
      end else if (tracking) begin
        width_left <= width_left - 1'b1;
      end
      if (!cfg.enable || load) begin
        tracking <= 1'b0;
      end else if (rise) begin
        tracking <= !width_one;
      end else if (tracking) begin
        tracking <= pps_q && !decide;
      end
    end
  end

  // Track the expected time as a distance from the counter
  // A miss adds its period one cycle late, so the add only waits for a flop. The window flags
  // are exact from the next cycle, because they compare against thresholds that already allow
  // for the periods still owed. A load places the expected time one period after the start
  // pulse on the new scale, LOAD_STEPS cycles closer than after the pulse's own decision.
  assign distance = distance_held + (owed ? period : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      distance_held <= '0;
      owed          <= 1'b0;
      upper_ok      <= 1'b0;
      below         <= 1'b0;
    end else if (load) begin
      distance_held <= after_load;
      owed          <= 1'b0;
      upper_ok      <= load_upper;
      below         <= load_below;
    end else if (accept_wide) begin
      distance_held <= after_qualify;
      owed          <= 1'b0;
      upper_ok      <= qualify_upper;
      below         <= qualify_below;
    end else begin
      distance_held <= add_parts(distance_held, owed ? period_less : -STEP, 1'b0);
      owed          <= miss;
      unique case ({
        owed, miss
      })
        2'b11: begin
          upper_ok <= (distance_held <= owed_upper);
          below    <= (distance_held < owed_below);
        end
        2'b10, 2'b01: begin
          upper_ok <= (distance_held <= miss_upper);
          below    <= (distance_held < miss_below);
        end
        default: begin
          upper_ok <= (distance_held <= step_upper);
          below    <= (distance_held < step_below);
        end
      endcase
    end
  end

  // Lock, count misses and re-acquire
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked  <= 1'b0;
      misses  <= '0;
      capture <= '0;
    end else begin
      if (!cfg.enable) begin
        locked <= 1'b0;
        misses <= '0;
      end else if (accept) begin
        locked <= 1'b1;
        misses <= '0;
      end else if (miss) begin
        if (miss_last) begin
          locked <= 1'b0;
          misses <= '0;
        end else if (misses != '1) begin
          misses <= misses + 1'b1;
        end
      end
      if (accept_wide) begin
        capture <= rise_wide ? count : pulse_time;
      end
    end
  end

  // Report the events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qualified_event <= 1'b0;
      runt_event      <= 1'b0;
      outside_event   <= 1'b0;
      missing_event   <= 1'b0;
      reacquire_event <= 1'b0;
    end else begin
      qualified_event <= accept;
      runt_event      <= runt;
      outside_event   <= outside;
      missing_event   <= miss;
      reacquire_event <= miss && miss_last;
    end
  end

  always_comb begin
    status           = '0;
    status.locked    = locked;
    status.capture   = capture;
    status.qualified = qualified_event;
    status.runt      = runt_event;
    status.outside   = outside_event;
    status.missing   = missing_event;
    status.reacquire = reacquire_event;
  end

`ifndef SYNTHESIS
  // Keep the reset off the sampled signals
  logic checks_off;
  assign checks_off = !rst_n;

  // One verdict per pulse
  a_one_verdict :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0({accept, outside, runt}))
  else $error("tbx_pps: pulse given two verdicts");

  a_wide_copies :
  assert property (@(posedge clk) disable iff (checks_off) rise_wide == rise && accept_wide == accept)
  else $error("tbx_pps: wide copy differs from its decision");

  a_claim_no_miss :
  assert property (@(posedge clk) disable iff (checks_off) !(accept && miss))
  else $error("tbx_pps: miss while a pulse qualifies");

  // Check the period copies and the thresholds against their plain sums
  a_period_copies :
  assert property (@(posedge clk) disable iff (checks_off)
      period_not_miss_upper == ~period && period_not_miss_below == ~period
      && period_not_owed_upper == ~period && period_not_owed_below == ~period)
  else $error("tbx_pps: period copy differs from the period");

  // Form the thresholds as plain sums
  logic thresholds_plain;
  assign thresholds_plain = miss_upper == tolerance + STEP - period
      && miss_below == -tolerance + STEP - period
      && owed_upper == tolerance + STEP - 2 * period
      && owed_below == -tolerance + STEP - 2 * period;

  a_thresholds_settled :
  assert property (@(posedge clk) disable iff (checks_off) $stable(
      {cfg.period, cfg.tolerance}
  ) [* 6] |-> thresholds_plain)
  else $error("tbx_pps: threshold off its plain sum");

  // Check the distance after a load against its plain sum
  logic [WIDTH_BITS-1:0] width_counted;
  assign width_counted = (cfg.min_width == '0) ? WIDTH_BITS'(1) : cfg.min_width;

  a_load_distance_settled :
  assert property (@(posedge clk) disable iff (checks_off) $stable(
      {cfg.period, cfg.min_width}
  ) [* 4] |-> after_load == DIST_BITS'(cfg.period) - STEP * DIST_BITS'(width_counted) - LOAD_LAG)
  else $error("tbx_pps: load distance off its plain sum");

  // Keep the expected time at most one period ahead
  a_distance_bounded :
  assert property (@(posedge clk) disable iff (checks_off || !cfg.enable) locked |-> distance <= period)
  else $error("tbx_pps: expected time more than a period ahead");

  a_flags_follow_distance :
  assert property (@(posedge clk) disable iff (checks_off || !cfg.enable)
      locked |-> (upper_ok == (distance <= tolerance)) && (below == (distance < -tolerance)))
  else $error("tbx_pps: window flags off the distance");

  // A miss moves the window on by one period
  a_miss_advances :
  assert property (@(posedge clk) disable iff (checks_off || !cfg.enable)
      (miss && !load) |=> distance == $past(
      distance
  ) - STEP + period)
  else $error("tbx_pps: miss did not advance the expected time");

  // Put a pulse one period after the start pulse on the expected time
  // The start pulse's decision comes LOAD_STEPS cycles before the load, as the sequencer takes it.
  // The check is left out while PPS is disabled, because PPS_PERIOD can then be rewritten between
  // the decision and the load, and the qualifier makes no use of the expected time until it locks.
  a_load_after_pulse :
  assert property (@(posedge clk) disable iff (checks_off || !cfg.enable)
      accept ##LOAD_STEPS load |=>
      distance == DIST_BITS'($past(rise ? count : pulse_time, LOAD_STEPS + 1)
      + TIME_BITS'(cfg.period) - $past(count) - TIME_BITS'(SAMPLES_PER_CYCLE)))
  else $error("tbx_pps: expected time after a load is not one period after the start pulse");
`endif

endmodule
