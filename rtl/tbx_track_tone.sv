// Tracking estimator of one tone

module tbx_track_tone
  import tbx_pkg::*;
(
    input  logic                                  clk,
    input  track_cfg_t                            cfg,
    input  logic                                  measured,
    input  logic                                  decided,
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
    output logic                                  retune_3,
    output logic                                  outlier_9,
    output logic                                  reacquire_9,
    output logic                                  bound_hit_11,
    output logic                                  taken_11,
    output logic signed [TRACK_ESTIMATE_BITS-1:0] estimate_11,
    output logic signed [  TRACK_OFFSET_BITS-1:0] applied_14,
    output logic signed [  TRACK_OFFSET_BITS-1:0] decided_14,
    output logic signed [TRACK_ESTIMATE_BITS-1:0] estimate_14,
    output logic        [                    7:0] run_14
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
  logic                             error_ok_8;
  logic                             usable_8;
  logic                             outlier_8;

  // Tone state carried along
  offset_t                          applied_q         [ 4:13];
  offset_t                          decided_q         [ 4:13];
  estimate_t                        estimate_q        [ 4:10];
  logic        [      RUN_BITS-1:0] run_q             [  4:8];
  logic        [      RUN_BITS-1:0] run_new_9;
  logic        [      RUN_BITS-1:0] run_new_q         [ 9:13];
  estimate_t                        estimate_new_q    [12:13];
  diff_t                            base_q            [  4:7];
  logic                             screen_q          [  4:8];

  // Estimate update
  logic signed [     SCALED_BITS:0] target_8;
  diff_t                            diff_8;
  logic        [      RUN_BITS-1:0] run_next;
  logic        [ ESTIMATE_BITS-1:0] bound;
  logic signed [     SCALED_BITS:0] target_9;
  logic signed [     STEP_BITS-1:0] step_9;
  logic                             target_high_9;
  logic                             target_low_9;
  logic                             usable_9;
  logic signed [     STEP_BITS-1:0] update_10;
  estimate_t                        target_limited_10;
  logic                             target_hit_10;
  logic                             usable_10;
  logic                             reacquire_10;
  logic                             update_high_10;
  logic                             update_low_10;
  estimate_t                        update_limited_10;

  // Decision
  diff_t                            distance_12;
  logic                             taken_12;
  logic        [     DIFF_BITS-1:0] threshold;
  logic                             far_13;
  logic signed [     JUMP_BITS-1:0] jump_13;
  logic                             taken_13;
  logic signed [     MOVE_BITS-1:0] step_limit;
  offset_t                          move_up_13;
  offset_t                          move_down_13;
  offset_t                          move_jump_13;
  offset_t                          moved_13;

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
    for (int stage = 5; stage <= 13; stage++) begin
      applied_q[stage] <= applied_q[stage-1];
      decided_q[stage] <= decided_q[stage-1];
    end
    for (int stage = 5; stage <= 10; stage++) begin
      estimate_q[stage] <= estimate_q[stage-1];
    end
    for (int stage = 5; stage <= 8; stage++) begin
      run_q[stage]    <= run_q[stage-1];
      screen_q[stage] <= screen_q[stage-1];
    end
    for (int stage = 5; stage <= 7; stage++) begin
      base_q[stage] <= base_q[stage-1];
    end
    for (int stage = 10; stage <= 13; stage++) begin
      run_new_q[stage] <= run_new_q[stage-1];
    end
    estimate_new_q[12] <= estimate_11;
    estimate_new_q[13] <= estimate_new_q[12];
    run_new_q[9] <= run_new_9;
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

  // Stage 7: saturate e, test it against the outlier limit and form 256 p + e and 256 p + e - f
  assign error_7 = saturate_error(wide_error_7);

  always_ff @(posedge clk) begin
    error_ok_8 <= (LIMIT_BITS'(error_7) <= $signed(
        {2'b00, cfg.outlier_limit}
    )) && (LIMIT_BITS'(error_7) >= -$signed(
        {2'b00, cfg.outlier_limit}
    ));
    target_8 <= (SCALED_BITS + 1)'($signed(
        {applied_q[7], BIN_SHIFT'(0)}
    )) + (SCALED_BITS + 1)'(error_7);
    diff_8 <= base_q[7] + DIFF_BITS'(error_7);
  end

  // Sort the record
  assign usable_8 = screen_q[8] && error_ok_8;
  assign outlier_8 = screen_q[8] && !error_ok_8;

  // Stage 8: shift 2 (256 p + e - f) by G, count the outlier run and bound 256 p + e
  assign run_next = (run_q[8] == RUN_MAX) ? RUN_MAX : run_q[8] + 1'b1;
  assign bound = ESTIMATE_BITS'({cfg.bound, BIN_SHIFT'(0)});

  always_ff @(posedge clk) begin
    step_9 <= $signed({diff_8, 1'b0}) >>> cfg.gain;
    outlier_9 <= outlier_8;
    reacquire_9 <= outlier_8 && (cfg.outlier_runs != '0) && (run_next >= cfg.outlier_runs);
    usable_9 <= usable_8;
    target_9 <= target_8;
    target_high_9 <= target_8 > (SCALED_BITS + 1)'($signed(bound));
    target_low_9 <= target_8 < -(SCALED_BITS + 1)'($signed(bound));
  end

  always_comb begin
    if (usable_8 || (outlier_8 && (cfg.outlier_runs != '0) && (run_next >= cfg.outlier_runs))) begin
      run_new_9 = '0;
    end else if (outlier_8) begin
      run_new_9 = run_next;
    end else begin
      run_new_9 = run_q[8];
    end
  end

  // Stage 9: add rnd(256 p + e - f, G) to f, as (2 f + (2 d >>> G) + 1) >>> 1
  always_ff @(posedge clk) begin
    update_10 <= STEP_BITS'((UPDATE_BITS'($signed(
        {estimate_q[9], 1'b0}
    )) + UPDATE_BITS'(step_9) + UPDATE_BITS'(1)) >>> 1);
    target_hit_10 <= target_high_9 || target_low_9;
    if (target_high_9) begin
      target_limited_10 <= $signed(bound);
    end else if (target_low_9) begin
      target_limited_10 <= -$signed(bound);
    end else begin
      target_limited_10 <= estimate_t'(target_9);
    end
    usable_10 <= usable_9;
    reacquire_10 <= reacquire_9;
  end

  // Stage 10: clamp the new estimate and pick it
  assign update_high_10 = update_10 > STEP_BITS'($signed(bound));
  assign update_low_10  = update_10 < -STEP_BITS'($signed(bound));

  always_comb begin
    if (update_high_10) begin
      update_limited_10 = $signed(bound);
    end else if (update_low_10) begin
      update_limited_10 = -$signed(bound);
    end else begin
      update_limited_10 = estimate_t'(update_10);
    end
  end

  always_ff @(posedge clk) begin
    if (reacquire_10) begin
      estimate_11  <= target_limited_10;
      bound_hit_11 <= target_hit_10;
    end else if (usable_10) begin
      estimate_11  <= update_limited_10;
      bound_hit_11 <= update_high_10 || update_low_10;
    end else begin
      estimate_11  <= estimate_q[10];
      bound_hit_11 <= 1'b0;
    end
    taken_11 <= usable_10 || reacquire_10;
  end

  // Stage 11: measure the estimate from the applied bin
  always_ff @(posedge clk) begin
    distance_12 <= DIFF_BITS'(estimate_11) - DIFF_BITS'($signed({applied_q[11], BIN_SHIFT'(0)}));
    taken_12 <= taken_11;
  end

  // Stage 12: apply the hysteresis and find the estimate's bin relative to p
  assign threshold = DIFF_BITS'(HALF_BIN) + DIFF_BITS'(cfg.hysteresis);

  always_ff @(posedge clk) begin
    far_13   <= (distance_12 > $signed(threshold)) || (distance_12 < -$signed(threshold));
    jump_13  <= JUMP_BITS'((distance_12 + $signed(DIFF_BITS'(HALF_BIN))) >>> BIN_SHIFT);
    taken_13 <= taken_12;
  end

  // Stage 13: limit the move to M bins
  // The three sums are formed in 11 bits. The one that is picked always lies between p and the
  // estimate's bin, so it fits.
  assign step_limit   = $signed({{(MOVE_BITS - 8) {1'b0}}, cfg.step});
  assign move_up_13   = applied_q[13] + offset_t'(step_limit);
  assign move_down_13 = applied_q[13] - offset_t'(step_limit);
  assign move_jump_13 = applied_q[13] + offset_t'(jump_13);

  always_comb begin
    if (MOVE_BITS'(jump_13) > step_limit) begin
      moved_13 = move_up_13;
    end else if (MOVE_BITS'(jump_13) < -step_limit) begin
      moved_13 = move_down_13;
    end else begin
      moved_13 = move_jump_13;
    end
  end

  always_ff @(posedge clk) begin
    applied_14  <= applied_q[13];
    estimate_14 <= estimate_new_q[13];
    run_14      <= run_new_q[13];
    if (!decided) begin
      decided_14 <= decided_q[13];
    end else if (taken_13 && far_13) begin
      decided_14 <= moved_13;
    end else begin
      decided_14 <= applied_q[13];
    end
  end

endmodule
