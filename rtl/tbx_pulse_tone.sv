// Pulse trigger of one tone

module tbx_pulse_tone
  import tbx_pkg::*;
(
    input  logic                                  clk,
    // The veto and the coincidence limit belong to the event store.
    /* verilator lint_off UNUSEDSIGNAL */
    input  capture_cfg_t                          cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                  capture_on,
    input  logic           [  EVENT_SEQ_BITS-1:0] seq,
    input  logic                                  flagged_7,
    input  logic signed    [   BASELINE_BITS-1:0] baseline_7,
    input  capture_phase_e                        phase_7,
    input  logic           [PULSE_COUNT_BITS-1:0] count_7,
    input  logic           [  EVENT_SEQ_BITS-1:0] trigger_seq_7,
    input  logic           [       PEAK_BITS-1:0] peak_7,
    input  logic           [PULSE_COUNT_BITS-1:0] peak_pos_7,
    input  logic           [       AREA_BITS-1:0] area_7,
    input  logic                                  pulse_flagged_7,
    input  logic                                  pulse_retuned_7,
    input  logic           [  THRESHOLD_BITS-1:0] threshold_7,
    input  logic                                  enable_7,
    input  pulse_meas_t                           meas_8,
    output logic                                  pulse_10,
    output logic                                  trigger_12,
    output logic                                  ended_12,
    output logic                                  truncated_12,
    output logic           [PULSE_COUNT_BITS-1:0] length_12,
    output logic signed    [   BASELINE_BITS-1:0] rounded_12,
    output logic signed    [   BASELINE_BITS-1:0] baseline_12,
    output capture_phase_e                        phase_12,
    output logic           [PULSE_COUNT_BITS-1:0] count_12,
    output logic           [  EVENT_SEQ_BITS-1:0] trigger_seq_12,
    output logic           [       PEAK_BITS-1:0] peak_12,
    output logic           [PULSE_COUNT_BITS-1:0] peak_pos_12,
    output logic           [       AREA_BITS-1:0] area_12,
    output logic                                  pulse_flagged_12,
    output logic                                  pulse_retuned_12
);

  localparam int unsigned FRACTION_BITS = BASELINE_FRACTION_BITS;
  localparam int unsigned ROUNDED_BITS = BASELINE_BITS - FRACTION_BITS + 1;
  localparam int unsigned DEVIATION_BITS = ROUNDED_BITS + 1;
  localparam int unsigned DIFF_BITS = BASELINE_BITS + 1;
  localparam int unsigned STEP_BITS = BASELINE_BITS + 1;
  localparam int unsigned LENGTH_BITS = PULSE_COUNT_BITS + 1;
  localparam int unsigned AREA_HALF = AREA_BITS / 2;
  localparam int unsigned MOVED_LOW_BITS = BASELINE_BITS / 2;
  localparam int unsigned MOVED_HIGH_BITS = BASELINE_BITS - MOVED_LOW_BITS;

  localparam logic [PEAK_BITS-1:0] PEAK_MAX = '1;

  typedef logic signed [ROUNDED_BITS-1:0] rounded_t;
  typedef logic signed [DEVIATION_BITS-1:0] deviation_t;
  typedef logic signed [BASELINE_BITS-1:0] baseline_t;
  typedef logic [PULSE_COUNT_BITS-1:0] count_t;

  // Tone state carried along
  baseline_t                            baseline_q       [8:11];
  capture_phase_e                       phase_q          [8:10];
  count_t                               count_q          [8:10];
  logic           [ EVENT_SEQ_BITS-1:0] trigger_seq_q    [8:11];
  logic           [      PEAK_BITS-1:0] peak_q           [8:11];
  count_t                               peak_pos_q       [8:10];
  logic           [      AREA_BITS-1:0] area_q           [8:10];
  logic                                 pulse_flagged_q  [8:10];
  logic                                 pulse_retuned_q  [8:10];
  logic           [ THRESHOLD_BITS-1:0] threshold_8;
  logic           [ THRESHOLD_BITS-1:0] end_threshold_8;
  logic           [ THRESHOLD_BITS-1:0] threshold_9;
  logic           [ THRESHOLD_BITS-1:0] end_threshold_9;
  rounded_t                             rounded_8;
  rounded_t                             rounded_q        [9:11];
  logic                                 screen_8;
  logic                                 flagged_q        [8:10];
  logic signed    [   MEASURE_BITS-1:0] meas_q           [9:11];

  // Counts of the record
  logic           [    LENGTH_BITS-1:0] length_8;
  count_t                               count_down_8;
  count_t                               length_9;
  count_t                               length_10;
  count_t                               count_down_9;
  count_t                               count_down_10;
  logic                                 at_length_9;
  logic                                 at_length_10;
  logic                                 warmed_9;
  logic                                 warmed_10;
  logic                                 hold_done_9;
  logic                                 hold_done_10;

  // Deviation and its tests
  deviation_t                           measured_8;
  deviation_t                           reference_8;
  deviation_t                           minuend_8;
  deviation_t                           subtrahend_8;
  deviation_t                           deviation_9;
  deviation_t                           deviation_10;
  logic signed    [      DIFF_BITS-1:0] target_diff_9;
  logic           [      STEP_BITS-1:0] step_10;
  logic                                 usable_9;
  logic                                 usable_10;
  logic                                 retune_9;
  logic                                 retune_10;
  logic                                 above_start_9;
  logic                                 above_end_10;
  logic                                 above_peak_10;
  logic           [      PEAK_BITS-1:0] clipped_10;
  logic           [      PEAK_BITS-1:0] clipped_11;
  logic                                 trigger_10;

  // Decisions
  logic                                 warmup_10;
  logic                                 idle_10;
  logic                                 active_10;
  logic                                 holdoff_10;
  logic                                 ends_clean_10;
  logic                                 ends_long_10;
  logic                                 accumulate_10;
  logic                                 seed_11;
  logic                                 update_11;
  logic                                 new_peak_11;
  logic                                 trigger_11;
  logic                                 ended_11;
  logic                                 truncated_11;
  count_t                               length_11;
  capture_phase_e                       phase_11;
  count_t                               count_11;
  count_t                               peak_pos_11;
  logic                                 pulse_flagged_11;
  logic                                 pulse_retuned_11;
  logic           [ MOVED_LOW_BITS+1:0] moved_low_10;
  logic           [ MOVED_LOW_BITS-1:0] moved_low_11;
  logic                                 moved_carry_11;
  logic           [MOVED_HIGH_BITS-1:0] step_high_11;
  logic           [MOVED_HIGH_BITS-1:0] moved_high_11;
  logic           [      AREA_BITS-1:0] area_base_10;
  logic           [      AREA_BITS-1:0] area_addend_10;
  logic           [        AREA_HALF:0] area_low_11;
  logic           [      AREA_HALF-1:0] area_high_11;
  logic           [      AREA_HALF-1:0] addend_high_11;

  // Stage 7: round the baseline, shift the threshold and count the record
  always_ff @(posedge clk) begin
    rounded_8 <= rounded_t'(baseline_7 >>> FRACTION_BITS)
        + rounded_t'({1'b0, baseline_7[FRACTION_BITS-1]});
    threshold_8 <= threshold_7;
    end_threshold_8 <= threshold_7 >> cfg.end_shift;
    screen_8 <= enable_7 && !flagged_7;
    length_8 <= LENGTH_BITS'(count_7) + 1'b1;
    count_down_8 <= count_7 - 1'b1;
  end

  // Stage 8: form d = s (m - bi) and m 2^12 - b, and compare the counts with the settings
  assign measured_8 = deviation_t'(meas_8.meas);
  assign reference_8 = deviation_t'(rounded_8);
  assign minuend_8 = cfg.negative ? reference_8 : measured_8;
  assign subtrahend_8 = cfg.negative ? measured_8 : reference_8;

  always_ff @(posedge clk) begin
    deviation_9 <= minuend_8 - subtrahend_8;
    target_diff_9 <= DIFF_BITS'($signed(
        {meas_8.meas, FRACTION_BITS'(0)}
    )) - DIFF_BITS'(baseline_q[8]);
    usable_9 <= screen_8 && !meas_8.retune;
    retune_9 <= meas_8.retune;
    at_length_9 <= length_8 >= LENGTH_BITS'(cfg.max_length);
    warmed_9 <= length_8 >= LENGTH_BITS'(cfg.warmup);
    hold_done_9 <= count_q[8] <= count_t'(1);
    length_9 <= count_t'(length_8);
    count_down_9 <= count_down_8;
    threshold_9 <= threshold_8;
    end_threshold_9 <= end_threshold_8;
  end

  // Carry the state to where it is used
  always_ff @(posedge clk) begin
    flagged_q[8] <= flagged_7;
    baseline_q[8] <= baseline_7;
    phase_q[8] <= phase_7;
    count_q[8] <= count_7;
    trigger_seq_q[8] <= trigger_seq_7;
    peak_q[8] <= peak_7;
    peak_pos_q[8] <= peak_pos_7;
    area_q[8] <= area_7;
    pulse_flagged_q[8] <= pulse_flagged_7;
    pulse_retuned_q[8] <= pulse_retuned_7;
    meas_q[9] <= meas_8.meas;
    deviation_10 <= deviation_9;
    for (int stage = 9; stage <= 10; stage++) begin
      phase_q[stage] <= phase_q[stage-1];
      count_q[stage] <= count_q[stage-1];
      peak_pos_q[stage] <= peak_pos_q[stage-1];
      pulse_flagged_q[stage] <= pulse_flagged_q[stage-1];
      pulse_retuned_q[stage] <= pulse_retuned_q[stage-1];
      flagged_q[stage] <= flagged_q[stage-1];
    end
    for (int stage = 9; stage <= 10; stage++) begin
      area_q[stage] <= area_q[stage-1];
    end
    for (int stage = 9; stage <= 11; stage++) begin
      baseline_q[stage] <= baseline_q[stage-1];
      trigger_seq_q[stage] <= trigger_seq_q[stage-1];
      peak_q[stage] <= peak_q[stage-1];
    end
    rounded_q[9] <= rounded_8;
    for (int stage = 10; stage <= 11; stage++) begin
      rounded_q[stage] <= rounded_q[stage-1];
      meas_q[stage] <= meas_q[stage-1];
    end
    length_10 <= length_9;
    count_down_10 <= count_down_9;
    at_length_10 <= at_length_9;
    warmed_10 <= warmed_9;
    hold_done_10 <= hold_done_9;
    usable_10 <= usable_9;
    retune_10 <= retune_9;
  end

  // Stage 9: compare d with the thresholds and the peak, and mark the pulse record
  assign above_start_9 = deviation_9 > deviation_t'(threshold_9);

  always_ff @(posedge clk) begin
    above_end_10 <= deviation_9 > deviation_t'(end_threshold_9);
    above_peak_10 <= deviation_9 > deviation_t'(peak_q[9]);
    clipped_10 <= (deviation_9 > deviation_t'(PEAK_MAX)) ? PEAK_MAX : deviation_9[PEAK_BITS-1:0];
    trigger_10 <= capture_on && (phase_q[9] == PHASE_IDLE) && usable_9 && above_start_9;
    pulse_10 <= capture_on && ((phase_q[9] == PHASE_ACTIVE) || (phase_q[9] == PHASE_HOLDOFF)
        || ((phase_q[9] == PHASE_IDLE) && usable_9 && above_start_9));
    // Keep only the bits of the step that reach the new baseline
    step_10 <= STEP_BITS'($signed({target_diff_9, 1'b0}) >>> cfg.gain);
  end

  // Stage 10: decide the next phase and count
  assign warmup_10 = capture_on && (phase_q[10] == PHASE_WARMUP);
  assign idle_10 = capture_on && (phase_q[10] == PHASE_IDLE);
  assign active_10 = capture_on && (phase_q[10] == PHASE_ACTIVE);
  assign holdoff_10 = capture_on && (phase_q[10] == PHASE_HOLDOFF);
  assign accumulate_10 = active_10 && usable_10 && above_end_10;
  assign ends_clean_10 = active_10 && usable_10 && !above_end_10;
  assign ends_long_10 = active_10 && !ends_clean_10 && at_length_10;

  always_ff @(posedge clk) begin
    phase_11 <= phase_q[10];
    count_11 <= count_q[10];
    if (warmup_10 && usable_10) begin
      phase_11 <= warmed_10 ? PHASE_IDLE : PHASE_WARMUP;
      count_11 <= warmed_10 ? '0 : length_10;
    end
    if (trigger_10) begin
      phase_11 <= PHASE_ACTIVE;
      count_11 <= count_t'(1);
    end
    if (active_10) begin
      count_11 <= length_10;
      if (ends_long_10) begin
        phase_11 <= PHASE_WARMUP;
        count_11 <= '0;
      end else if (ends_clean_10) begin
        phase_11 <= (cfg.holdoff == '0) ? PHASE_IDLE : PHASE_HOLDOFF;
        count_11 <= cfg.holdoff;
      end
    end
    if (holdoff_10) begin
      phase_11 <= hold_done_10 ? PHASE_IDLE : PHASE_HOLDOFF;
      count_11 <= hold_done_10 ? '0 : count_down_10;
    end
  end

  // Stage 10: add the low half of the baseline update
  // The update (2 b + step + 1) / 2 is added in two halves with a registered carry, like the
  // area, because the whole add as one chain missed the clock in the 64-tone synthesis.
  assign moved_low_10 = (MOVED_LOW_BITS + 2)'({baseline_q[10][MOVED_LOW_BITS-1:0], 1'b0})
      + (MOVED_LOW_BITS + 2)'(step_10[MOVED_LOW_BITS:0]) + (MOVED_LOW_BITS + 2)'(1);

  // Stage 10: decide the pulse fields and the baseline update
  always_ff @(posedge clk) begin
    seed_11 <= warmup_10 && usable_10 && (count_q[10] == '0);
    update_11 <= usable_10 && ((warmup_10 && (count_q[10] != '0)) || (idle_10 && !trigger_10));
    moved_low_11 <= moved_low_10[MOVED_LOW_BITS:1];
    moved_carry_11 <= moved_low_10[MOVED_LOW_BITS+1];
    step_high_11 <= step_10[BASELINE_BITS:MOVED_LOW_BITS+1];
    new_peak_11 <= trigger_10 || (accumulate_10 && above_peak_10);
    clipped_11 <= clipped_10;
    peak_pos_11 <= trigger_10 ? '0 : count_q[10];
    trigger_11 <= trigger_10;
    ended_11 <= ends_clean_10 || ends_long_10;
    truncated_11 <= ends_long_10;
    length_11 <= length_10;
    pulse_flagged_11 <= pulse_flagged_q[10];
    pulse_retuned_11 <= pulse_retuned_q[10];
    if (trigger_10) begin
      pulse_flagged_11 <= 1'b0;
      pulse_retuned_11 <= 1'b0;
    end else if (active_10 && !usable_10) begin
      pulse_flagged_11 <= pulse_flagged_q[10] || flagged_q[10];
      pulse_retuned_11 <= pulse_retuned_q[10] || retune_10;
    end
    if (!(trigger_10 || (accumulate_10 && above_peak_10))) begin
      peak_pos_11 <= peak_pos_q[10];
    end
  end

  // Stage 10: add the low half of d to the area, or start the area at d
  // The area is not saturated. Each d is at most 2^20 and a pulse adds at most 255 of them, so
  // the area stays below 2^29 and never reaches the saturation value.
  assign area_base_10   = trigger_10 ? '0 : area_q[10];
  assign area_addend_10 = (trigger_10 || accumulate_10) ? AREA_BITS'(deviation_10) : '0;

  always_ff @(posedge clk) begin
    area_low_11 <= (AREA_HALF + 1)'(area_base_10[AREA_HALF-1:0])
        + (AREA_HALF + 1)'(area_addend_10[AREA_HALF-1:0]);
    area_high_11 <= area_base_10[AREA_BITS-1:AREA_HALF];
    addend_high_11 <= area_addend_10[AREA_BITS-1:AREA_HALF];
  end

  // Stage 11: carry into the high half of the baseline update
  assign moved_high_11 = baseline_q[11][BASELINE_BITS-1:MOVED_LOW_BITS] + step_high_11
      + MOVED_HIGH_BITS'(moved_carry_11);

  // Stage 11: carry into the high half of the area and pick the new baseline and peak
  always_ff @(posedge clk) begin
    area_12 <= {
      area_high_11 + addend_high_11 + AREA_HALF'(area_low_11[AREA_HALF]), area_low_11[AREA_HALF-1:0]
    };
    if (seed_11) begin
      baseline_12 <= {meas_q[11], FRACTION_BITS'(0)};
    end else if (update_11) begin
      baseline_12 <= {moved_high_11, moved_low_11};
    end else begin
      baseline_12 <= baseline_q[11];
    end
    peak_12 <= new_peak_11 ? clipped_11 : peak_q[11];
    trigger_seq_12 <= trigger_11 ? seq : trigger_seq_q[11];
    rounded_12 <= baseline_t'(rounded_q[11]);
    peak_pos_12 <= peak_pos_11;
    phase_12 <= phase_11;
    count_12 <= count_11;
    pulse_flagged_12 <= pulse_flagged_11;
    pulse_retuned_12 <= pulse_retuned_11;
    trigger_12 <= trigger_11;
    ended_12 <= ended_11;
    truncated_12 <= truncated_11;
    length_12 <= length_11;
  end

endmodule
