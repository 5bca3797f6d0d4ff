// Tracking estimator of one tone

module tbx_track_tone
  import tbx_pkg::*;
(
    input  logic                                  clk,
    input  track_cfg_t                            cfg,
    input  logic                                  measured,
    input  logic                                  decided,
    input  logic                                  window_track,
    input  logic                                  retune_window,
    input  logic                                  window_clean,
    input  acc_result_t                           acc_1,
    input  logic signed [  TRACK_OFFSET_BITS-1:0] applied_3,
    input  logic signed [  TRACK_OFFSET_BITS-1:0] decided_3,
    input  logic signed [TRACK_ESTIMATE_BITS-1:0] estimate_3,
    input  logic        [                    7:0] run_3,
    input  logic signed [           ETA_BITS-1:0] eta_re_3,
    input  logic signed [           ETA_BITS-1:0] eta_im_3,
    input  logic                                  enable_3,
    input  logic                                  pulse_10,
    output logic                                  retune_3,
    output logic signed [       MEASURE_BITS-1:0] target_8,
    output logic                                  outlier_11,
    output logic                                  reacquire_11,
    output logic                                  bound_hit_13,
    output logic                                  taken_13,
    output logic signed [TRACK_ESTIMATE_BITS-1:0] estimate_13,
    output logic signed [  TRACK_OFFSET_BITS-1:0] applied_16,
    output logic signed [  TRACK_OFFSET_BITS-1:0] decided_16,
    output logic signed [TRACK_ESTIMATE_BITS-1:0] estimate_16,
    output logic        [                    7:0] run_16
);

  localparam int unsigned OFFSET_BITS = TRACK_OFFSET_BITS;
  localparam int unsigned ESTIMATE_BITS = TRACK_ESTIMATE_BITS;
  localparam int unsigned RUN_BITS = 8;
  localparam int unsigned BIN_SHIFT = 8;
  localparam int unsigned BYTE_BITS = 8;
  localparam int unsigned PIECE_BITS = 2 * BYTE_BITS;
  localparam int unsigned HIGH_SUM_BITS = PIECE_BITS + 1;
  localparam int unsigned CROSS_SUM_BITS = PIECE_BITS + 2;
  localparam int unsigned LOW_SUM_BITS = PIECE_BITS + 2;
  localparam int unsigned MIDDLE_BITS = CROSS_SUM_BITS + 1;
  localparam int unsigned SUM_BITS = 2 * ETA_BITS + 1;
  localparam int unsigned ROUNDED_BITS = SUM_BITS - TRACK_ERROR_SHIFT;
  localparam int unsigned HALF_ERROR = 1 << (TRACK_ERROR_SHIFT - 1);
  localparam int unsigned LIMIT_BITS = TRACK_ERROR_BITS + 2;
  localparam int unsigned SCALED_BITS = OFFSET_BITS + BIN_SHIFT;
  localparam int unsigned DIFF_BITS = ESTIMATE_BITS + 1;
  localparam int unsigned STEP_BITS = DIFF_BITS + 1;
  localparam int unsigned UPDATE_BITS = STEP_BITS + 1;
  localparam int unsigned JUMP_BITS = DIFF_BITS - BIN_SHIFT;
  localparam int unsigned MOVE_BITS = JUMP_BITS + 1;
  localparam int unsigned HALF_BIN = 1 << (BIN_SHIFT - 1);

  localparam logic [RUN_BITS-1:0] RUN_MAX = '1;

  typedef logic signed [OFFSET_BITS-1:0] offset_t;
  typedef logic signed [ESTIMATE_BITS-1:0] estimate_t;
  typedef logic signed [TRACK_ERROR_BITS-1:0] error_t;
  typedef logic signed [DIFF_BITS-1:0] diff_t;

  // Scaled record and error
  logic signed [      ACC_BITS-1:0] scaled_i_2;
  logic signed [      ACC_BITS-1:0] scaled_q_2;
  logic                             saturated_2;
  error_t                           zs_re_3;
  error_t                           zs_im_3;
  logic                             saturated_3;
  logic signed [     BYTE_BITS-1:0] eta_high_3        [    2];
  logic        [     BYTE_BITS-1:0] eta_low_3         [    2];
  logic signed [     BYTE_BITS-1:0] zs_high_3         [    2];
  logic        [     BYTE_BITS-1:0] zs_low_3          [    2];
  logic signed [    PIECE_BITS-1:0] high_high_4       [    2];
  logic signed [    PIECE_BITS-1:0] high_low_4        [    2];
  logic signed [    PIECE_BITS-1:0] low_high_4        [    2];
  logic        [    PIECE_BITS-1:0] low_low_4         [    2];
  logic signed [ HIGH_SUM_BITS-1:0] high_sum_5;
  logic signed [CROSS_SUM_BITS-1:0] cross_sum_5;
  logic        [  LOW_SUM_BITS-1:0] low_sum_5;
  logic signed [ HIGH_SUM_BITS-1:0] high_sum_6;
  logic signed [   MIDDLE_BITS-1:0] middle_6;
  logic signed [  ROUNDED_BITS-1:0] wide_error_7;
  error_t                           error_7;
  offset_t                          in_force_7;
  logic                             error_ok_8;
  diff_t                            diff_8;

  // Tone state carried along
  offset_t                          applied_q         [ 4:15];
  offset_t                          decided_q         [ 4:15];
  estimate_t                        estimate_q        [ 4:12];
  logic        [      RUN_BITS-1:0] run_q             [ 4:10];
  logic        [      RUN_BITS-1:0] run_new_11;
  logic        [      RUN_BITS-1:0] run_new_q         [11:15];
  estimate_t                        estimate_new_q    [14:15];
  diff_t                            base_q            [  4:7];
  logic                             screen_q          [ 4:10];

  // Measurement held for the pulse bit
  logic        [      RUN_BITS-1:0] run_next_8;
  logic        [      RUN_BITS-1:0] run_next_q        [ 9:10];
  logic                             runs_reached_q    [ 9:10];
  logic                             error_ok_q        [ 9:10];
  logic signed [  MEASURE_BITS-1:0] target_q          [ 9:10];
  diff_t                            diff_q            [ 9:10];
  logic                             usable_10;
  logic                             outlier_10;
  logic                             reacquire_10;

  // Estimate update
  logic        [ ESTIMATE_BITS-1:0] bound;
  logic signed [  MEASURE_BITS-1:0] target_11;
  logic signed [     STEP_BITS-1:0] step_11;
  logic                             target_high_11;
  logic                             target_low_11;
  logic                             usable_11;
  logic signed [     STEP_BITS-1:0] update_12;
  estimate_t                        target_limited_12;
  logic                             target_hit_12;
  logic                             usable_12;
  logic                             reacquire_12;
  logic                             update_high_12;
  logic                             update_low_12;
  estimate_t                        update_limited_12;

  // Decision
  diff_t                            distance_14;
  logic                             taken_14;
  logic        [     DIFF_BITS-1:0] threshold;
  logic                             far_15;
  logic signed [     JUMP_BITS-1:0] jump_15;
  logic                             taken_15;
  logic signed [     MOVE_BITS-1:0] step_limit;
  offset_t                          move_up_15;
  offset_t                          move_down_15;
  offset_t                          move_jump_15;
  offset_t                          moved_15;

  // Clamp a 32-bit value to 16 bits
  function automatic error_t saturate(input logic signed [ACC_BITS-1:0] value);
    if (value[ACC_BITS-1:TRACK_ERROR_BITS-1] == '0 || value[ACC_BITS-1:TRACK_ERROR_BITS-1] == '1) begin
      return error_t'(value);
    end
    return value[ACC_BITS-1] ? {1'b1, {(TRACK_ERROR_BITS - 1) {1'b0}}}
        : {1'b0, {(TRACK_ERROR_BITS - 1) {1'b1}}};
  endfunction

  // Clamp the rounded sum to 16 bits
  function automatic error_t saturate_error(input logic signed [ROUNDED_BITS-1:0] value);
    if (value[ROUNDED_BITS-1:TRACK_ERROR_BITS-1] == '0
        || value[ROUNDED_BITS-1:TRACK_ERROR_BITS-1] == '1) begin
      return error_t'(value);
    end
    return value[ROUNDED_BITS-1] ? {1'b1, {(TRACK_ERROR_BITS - 1) {1'b0}}}
        : {1'b0, {(TRACK_ERROR_BITS - 1) {1'b1}}};
  endfunction

  // Stage 1: scale I and Q
  always_ff @(posedge clk) begin
    scaled_i_2  <= $signed(acc_1.i) >>> cfg.scale;
    scaled_q_2  <= $signed(acc_1.q) >>> cfg.scale;
    saturated_2 <= acc_1.sat;
  end

  // Stage 2: saturate to 16 bits
  always_ff @(posedge clk) begin
    zs_re_3     <= saturate(scaled_i_2);
    zs_im_3     <= saturate(scaled_q_2);
    saturated_3 <= saturated_2;
  end

  // Flag a moved tone in the windows around its landing
  assign retune_3 = retune_window && (decided_3 != applied_3);

  // Stage 3: multiply the bytes of eta and zs, high bytes signed and low bytes unsigned
  // Term 0 is re(eta) x im(zs) and term 1 is im(eta) x re(zs). Every piece fits 16 bits.
  assign eta_high_3 = '{eta_re_3[ETA_BITS-1:BYTE_BITS], eta_im_3[ETA_BITS-1:BYTE_BITS]};
  assign eta_low_3 = '{eta_re_3[BYTE_BITS-1:0], eta_im_3[BYTE_BITS-1:0]};
  assign zs_high_3 = '{
          zs_im_3[TRACK_ERROR_BITS-1:BYTE_BITS],
          zs_re_3[TRACK_ERROR_BITS-1:BYTE_BITS]
      };
  assign zs_low_3 = '{zs_im_3[BYTE_BITS-1:0], zs_re_3[BYTE_BITS-1:0]};

  always_ff @(posedge clk) begin
    for (int term = 0; term < 2; term++) begin
      high_high_4[term] <= eta_high_3[term] * zs_high_3[term];
      high_low_4[term]  <= eta_high_3[term] * $signed({1'b0, zs_low_3[term]});
      low_high_4[term]  <= $signed({1'b0, eta_low_3[term]}) * zs_high_3[term];
      low_low_4[term]   <= eta_low_3[term] * zs_low_3[term];
    end
  end

  // Carry the state to where it is used
  always_ff @(posedge clk) begin
    base_q[4] <= DIFF_BITS'($signed({applied_3, BIN_SHIFT'(0)})) - DIFF_BITS'(estimate_3);
    screen_q[4] <= measured && window_clean && enable_3 && !saturated_3 && !retune_3;
    applied_q[4] <= applied_3;
    decided_q[4] <= decided_3;
    estimate_q[4] <= estimate_3;
    run_q[4] <= run_3;
    for (int stage = 5; stage <= 15; stage++) begin
      applied_q[stage] <= applied_q[stage-1];
      decided_q[stage] <= decided_q[stage-1];
    end
    for (int stage = 5; stage <= 12; stage++) begin
      estimate_q[stage] <= estimate_q[stage-1];
    end
    for (int stage = 5; stage <= 10; stage++) begin
      run_q[stage]    <= run_q[stage-1];
      screen_q[stage] <= screen_q[stage-1];
    end
    for (int stage = 5; stage <= 7; stage++) begin
      base_q[stage] <= base_q[stage-1];
    end
    for (int stage = 12; stage <= 15; stage++) begin
      run_new_q[stage] <= run_new_q[stage-1];
    end
    estimate_new_q[14] <= estimate_13;
    estimate_new_q[15] <= estimate_new_q[14];
    run_new_q[11] <= run_new_11;
  end

  // Stage 4: add the pieces of equal weight, the low ones with the rounding half
  always_ff @(posedge clk) begin
    high_sum_5 <= HIGH_SUM_BITS'(high_high_4[0]) + HIGH_SUM_BITS'(high_high_4[1]);
    cross_sum_5 <= CROSS_SUM_BITS'(high_low_4[0]) + CROSS_SUM_BITS'(low_high_4[0])
        + CROSS_SUM_BITS'(high_low_4[1]) + CROSS_SUM_BITS'(low_high_4[1]);
    low_sum_5 <= LOW_SUM_BITS'(low_low_4[0]) + LOW_SUM_BITS'(low_low_4[1])
        + LOW_SUM_BITS'(HALF_ERROR);
  end

  // Stage 5: carry the low sum into the cross sum
  // The low 8 bits of the low sum lie below every other piece, so they are dropped.
  always_ff @(posedge clk) begin
    high_sum_6 <= high_sum_5;
    middle_6   <= MIDDLE_BITS'(cross_sum_5) + MIDDLE_BITS'(low_sum_5 >> BYTE_BITS);
  end

  // Stage 6: add the high sum and keep the total from bit 14 up
  // The high sum has weight 2^16, so only the middle sum's bits from 6 up reach the adder.
  always_ff @(posedge clk) begin
    wide_error_7 <= (ROUNDED_BITS'(high_sum_6) <<< (2 * BYTE_BITS - TRACK_ERROR_SHIFT))
        + ROUNDED_BITS'(middle_6 >>> (TRACK_ERROR_SHIFT - BYTE_BITS));
  end

  // Stage 6: take the offset in force, which is zero while the loop is off
  always_ff @(posedge clk) begin
    in_force_7 <= window_track ? applied_q[6] : '0;
  end

  // Stage 7: saturate e, test it against the outlier limit and form 256 p + e and 256 p + e - f
  assign error_7 = saturate_error(wide_error_7);

  always_ff @(posedge clk) begin
    error_ok_8 <= (LIMIT_BITS'(error_7) <= $signed(
        {2'b00, cfg.outlier_limit}
    )) && (LIMIT_BITS'(error_7) >= -$signed(
        {2'b00, cfg.outlier_limit}
    ));
    target_8 <= MEASURE_BITS'($signed({in_force_7, BIN_SHIFT'(0)})) + MEASURE_BITS'(error_7);
    diff_8 <= base_q[7] + DIFF_BITS'(error_7);
  end

  // Stage 8: count the outlier run ahead of the pulse bit
  assign run_next_8 = (run_q[8] == RUN_MAX) ? RUN_MAX : run_q[8] + 1'b1;

  always_ff @(posedge clk) begin
    run_next_q[9] <= run_next_8;
    runs_reached_q[9] <= (cfg.outlier_runs != '0) && (run_next_8 >= cfg.outlier_runs);
    error_ok_q[9] <= error_ok_8;
    target_q[9] <= target_8;
    diff_q[9] <= diff_8;
  end

  // Stage 9: wait for the pulse bit
  always_ff @(posedge clk) begin
    run_next_q[10] <= run_next_q[9];
    runs_reached_q[10] <= runs_reached_q[9];
    error_ok_q[10] <= error_ok_q[9];
    target_q[10] <= target_q[9];
    diff_q[10] <= diff_q[9];
  end

  // Sort the record, a pulse record being neither usable nor an outlier
  assign usable_10 = screen_q[10] && error_ok_q[10] && !pulse_10;
  assign outlier_10 = screen_q[10] && !error_ok_q[10] && !pulse_10;
  assign reacquire_10 = outlier_10 && runs_reached_q[10];

  // Stage 10: shift 2 (256 p + e - f) by G, end the outlier run and bound 256 p + e
  assign bound = ESTIMATE_BITS'({cfg.bound, BIN_SHIFT'(0)});

  always_ff @(posedge clk) begin
    step_11 <= $signed({diff_q[10], 1'b0}) >>> cfg.gain;
    outlier_11 <= outlier_10;
    reacquire_11 <= reacquire_10;
    usable_11 <= usable_10;
    target_11 <= target_q[10];
    target_high_11 <= target_q[10] > MEASURE_BITS'($signed(bound));
    target_low_11 <= target_q[10] < -MEASURE_BITS'($signed(bound));
  end

  always_comb begin
    if (usable_10 || reacquire_10) begin
      run_new_11 = '0;
    end else if (outlier_10) begin
      run_new_11 = run_next_q[10];
    end else begin
      run_new_11 = run_q[10];
    end
  end

  // Stage 11: add rnd(256 p + e - f, G) to f, as (2 f + (2 d >>> G) + 1) >>> 1
  always_ff @(posedge clk) begin
    update_12 <= STEP_BITS'((UPDATE_BITS'($signed(
        {estimate_q[11], 1'b0}
    )) + UPDATE_BITS'(step_11) + UPDATE_BITS'(1)) >>> 1);
    target_hit_12 <= target_high_11 || target_low_11;
    if (target_high_11) begin
      target_limited_12 <= $signed(bound);
    end else if (target_low_11) begin
      target_limited_12 <= -$signed(bound);
    end else begin
      target_limited_12 <= estimate_t'(target_11);
    end
    usable_12 <= usable_11;
    reacquire_12 <= reacquire_11;
  end

  // Stage 12: clamp the new estimate and pick it
  assign update_high_12 = update_12 > STEP_BITS'($signed(bound));
  assign update_low_12  = update_12 < -STEP_BITS'($signed(bound));

  always_comb begin
    if (update_high_12) begin
      update_limited_12 = $signed(bound);
    end else if (update_low_12) begin
      update_limited_12 = -$signed(bound);
    end else begin
      update_limited_12 = estimate_t'(update_12);
    end
  end

  always_ff @(posedge clk) begin
    if (reacquire_12) begin
      estimate_13  <= target_limited_12;
      bound_hit_13 <= target_hit_12;
    end else if (usable_12) begin
      estimate_13  <= update_limited_12;
      bound_hit_13 <= update_high_12 || update_low_12;
    end else begin
      estimate_13  <= estimate_q[12];
      bound_hit_13 <= 1'b0;
    end
    taken_13 <= usable_12 || reacquire_12;
  end

  // Stage 13: measure the estimate from the applied bin
  always_ff @(posedge clk) begin
    distance_14 <= DIFF_BITS'(estimate_13) - DIFF_BITS'($signed({applied_q[13], BIN_SHIFT'(0)}));
    taken_14 <= taken_13;
  end

  // Stage 14: apply the hysteresis and find the estimate's bin relative to p
  assign threshold = DIFF_BITS'(HALF_BIN) + DIFF_BITS'(cfg.hysteresis);

  always_ff @(posedge clk) begin
    far_15   <= (distance_14 > $signed(threshold)) || (distance_14 < -$signed(threshold));
    jump_15  <= JUMP_BITS'((distance_14 + $signed(DIFF_BITS'(HALF_BIN))) >>> BIN_SHIFT);
    taken_15 <= taken_14;
  end

  // Stage 15: limit the move to M bins
  // The three sums are formed in 11 bits. The one that is picked always lies between p and the
  // estimate's bin, so it fits.
  assign step_limit   = $signed({{(MOVE_BITS - 8) {1'b0}}, cfg.step});
  assign move_up_15   = applied_q[15] + offset_t'(step_limit);
  assign move_down_15 = applied_q[15] - offset_t'(step_limit);
  assign move_jump_15 = applied_q[15] + offset_t'(jump_15);

  always_comb begin
    if (MOVE_BITS'(jump_15) > step_limit) begin
      moved_15 = move_up_15;
    end else if (MOVE_BITS'(jump_15) < -step_limit) begin
      moved_15 = move_down_15;
    end else begin
      moved_15 = move_jump_15;
    end
  end

  always_ff @(posedge clk) begin
    applied_16  <= applied_q[15];
    estimate_16 <= estimate_new_q[15];
    run_16      <= run_new_q[15];
    if (!decided) begin
      decided_16 <= decided_q[15];
    end else if (taken_15 && far_15) begin
      decided_16 <= moved_15;
    end else begin
      decided_16 <= applied_q[15];
    end
  end

  // Keep 256 p + e within the measurement handed to capture
  if (SCALED_BITS + 1 != MEASURE_BITS) begin : g_measure_width
    $error("tbx_track_tone: 256 p + e takes %0d bits, the measurement %0d", SCALED_BITS + 1,
           MEASURE_BITS);
  end

endmodule
