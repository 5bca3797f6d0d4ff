// Tone quality monitor

module tbx_qmon
  import tbx_pkg::*;
#(
    parameter cfg_t CFG   = CFG_PRODUCT,
    parameter type  req_t = rec_t,
    parameter type  rsp_t = rec_t
) (
    input  logic        clk,
    input  logic        rst_n,
    input  mon_cfg_t    cfg,
    input  req_t        in,
    output rsp_t        out,
    output mon_events_t events
);

  localparam int unsigned TONES = CFG.tones;
  localparam int unsigned TONE_BITS = $clog2(TONES);
  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_DEPTH = TONES / BANKS;
  localparam int unsigned BANK_ADDR_BITS = TONE_BITS - 1;

  // Pipeline stages, a record entering in cycle c is in stage s in cycle c + s
  localparam int unsigned LATENCY = LAT_QMON;
  localparam int unsigned STAGE_READ = 1;
  localparam int unsigned STAGE_STATE = 3;
  localparam int unsigned STAGE_DECIDE = LATENCY - 1;
  localparam int unsigned STAGE_WRITE = LATENCY;
  localparam int unsigned READ_TO_WRITE = STAGE_WRITE - STAGE_READ;

  // Number formats
  localparam int unsigned PARTS = 2;
  localparam int unsigned PART_I = 0;
  localparam int unsigned PART_Q = 1;
  localparam int unsigned VALUE_BITS = ACC_BITS;
  localparam int unsigned FRACTION_BITS = 8;
  localparam int unsigned MEAN_BITS = VALUE_BITS + FRACTION_BITS;
  localparam int unsigned VAR_BITS = 2 * VALUE_BITS - 1;
  localparam int unsigned STEP_BITS = MEAN_BITS + 1;
  localparam int unsigned COUNT_BITS = 8;
  localparam int unsigned SHIFT_BITS = 4;
  localparam int unsigned K_BITS = 4;
  localparam int unsigned K2_BITS = 2 * K_BITS;

  // Carry chains are cut into pieces of at most 26 bits, one piece per stage
  localparam int unsigned HALF_BITS = VALUE_BITS / 2;
  localparam int unsigned MEAN_SPLIT = 20;
  localparam int unsigned MEAN_HIGH_BITS = MEAN_BITS - MEAN_SPLIT;
  localparam int unsigned VALUE_SPLIT = MEAN_SPLIT - FRACTION_BITS;
  localparam int unsigned SUM_BITS = VAR_BITS + (1 << SHIFT_BITS) - 1;
  localparam int unsigned CHUNK_LOW = 26;
  localparam int unsigned CHUNK_HIGH = 52;
  localparam int unsigned CHUNK_MID_BITS = CHUNK_HIGH - CHUNK_LOW;
  localparam int unsigned CHUNK_TOP_BITS = SUM_BITS - CHUNK_HIGH;

  // Multiplier slices, every product is 8 x 8
  localparam int unsigned BYTE_BITS = 8;
  localparam int unsigned PRODUCT_BITS = 2 * BYTE_BITS;
  localparam int unsigned VALUE_BYTES = VALUE_BITS / BYTE_BITS;
  localparam int unsigned VAR_BYTES = (VAR_BITS + BYTE_BITS - 1) / BYTE_BITS;
  localparam int unsigned CROSSES = VALUE_BYTES * (VALUE_BYTES - 1) / 2;

  localparam logic [COUNT_BITS-1:0] COUNT_MAX = '1;
  localparam logic [VALUE_BITS-1:0] MAGNITUDE_OVER = {1'b0, {(VALUE_BITS - 1) {1'b1}}};
  localparam logic [VALUE_BITS-1:0] MAGNITUDE_UNDER = {1'b1, {(VALUE_BITS - 1) {1'b0}}};

  // Settings of one frame
  typedef struct packed {
    logic                  enable;
    logic                  substitute;
    logic [K2_BITS-1:0]    k2;
    logic [SHIFT_BITS-1:0] mean_shift;
    logic [SHIFT_BITS-1:0] var_shift;
    logic [COUNT_BITS-1:0] warmup;
    logic [COUNT_BITS-1:0] restart;
  } frame_cfg_t;

  // Per-tone state word in the RAM
  typedef struct packed {
    logic [COUNT_BITS-1:0]           warm;
    logic [COUNT_BITS-1:0]           flagged;
    logic [PARTS-1:0][MEAN_BITS-1:0] mean;
    logic [PARTS-1:0][VAR_BITS-1:0]  variance;
  } state_t;

  // Counts and events of the write-back stage
  typedef struct packed {
    logic                  write;
    logic                  glitch;
    logic [COUNT_BITS-1:0] warm;
    logic [COUNT_BITS-1:0] flagged;
  } writeback_t;

  localparam int unsigned STATE_BITS = $bits(state_t);

  // Record control through the pipeline
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
  } mark_t;

  typedef struct packed {
    logic [TONE_BITS-1:0]  tone;
    logic                  active;
    logic                  fresh;
    logic                  reseed;
    frame_cfg_t            frame;
    logic [COUNT_BITS-1:0] warm;
    logic [COUNT_BITS-1:0] flagged;
  } ctl_t;

  // Carry-save pair of rows
  typedef logic [SUM_BITS-1:0] wide_t;

  typedef struct packed {
    wide_t carry;
    wide_t sum;
  } rows_t;

  // Outcome of the judgement
  typedef struct packed {
    logic                  write;
    logic                  start;
    logic                  reseed;
    logic                  update;
    logic                  glitch;
    logic                  substituted;
    logic                  warmup;
    logic [COUNT_BITS-1:0] warm;
    logic [COUNT_BITS-1:0] flagged;
  } decision_t;

  // Entry
  frame_cfg_t                       frame_q;
  logic                             primed_q;
  logic        [    EPOCH_BITS-1:0] epoch_q;
  logic                             refresh;
  logic        [     TONE_BITS-1:0] next_tone_q;
  logic        [     TONE_BITS-1:0] entry_tone;
  logic                             refresh_1;
  logic        [         TONES-1:0] fresh_q;
  logic        [         TONES-1:0] reseed_q;
  logic                             usable_1;
  logic                             active_1;
  logic                             retune_1;
  logic                             pulse_1;

  // Pipelines
  mark_t                            mark_q       [  1:LATENCY];
  req_t                             rec_q        [1:LATENCY-1];
  ctl_t                             ctl_q        [  1:LATENCY];
  ctl_t                             ctl_1;
  state_t                           state_3;
  logic        [         PARTS-1:0] over_9;
  logic                             flagged_9;
  logic                             restart_9;
  logic        [    COUNT_BITS-1:0] flag_count_9;
  decision_t                        decision;
  writeback_t                       writeback_10;
  logic signed [    VALUE_BITS-1:0] mean_value_9 [      PARTS];
  logic        [     MEAN_BITS-1:0] mean_next_10 [      PARTS];
  logic        [      VAR_BITS-1:0] var_next_10  [      PARTS];
  rsp_t                             out_q;

  // State RAM banks
  logic        [         BANKS-1:0] read_here;
  logic        [         BANKS-1:0] write_here;
  logic        [         BANKS-1:0] bank_en;
  logic        [         BANKS-1:0] bank_we;
  logic        [         BANKS-1:0] hold_valid_q;
  logic        [BANK_ADDR_BITS-1:0] bank_addr    [      BANKS];
  logic        [BANK_ADDR_BITS-1:0] hold_addr_q  [      BANKS];
  logic        [    STATE_BITS-1:0] bank_wdata   [      BANKS];
  logic        [    STATE_BITS-1:0] bank_rdata   [      BANKS];
  logic        [    STATE_BITS-1:0] hold_data_q  [      BANKS];
  state_t                           write_state;
  logic        [     TONE_BITS-1:0] read_tone;
  logic        [     TONE_BITS-1:0] write_tone;

  // Sample the settings and apply the epoch rule at the first record
  assign refresh = cfg.enable && (!primed_q || in.hdr.epoch != epoch_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q   <= '0;
      primed_q  <= 1'b0;
      epoch_q   <= '0;
      refresh_1 <= 1'b0;
    end else begin
      refresh_1 <= in.valid && in.first && refresh;
      if (in.valid && in.first) begin
        frame_q.enable     <= cfg.enable;
        frame_q.substitute <= cfg.substitute;
        frame_q.k2         <= K2_BITS'(cfg.k) * K2_BITS'(cfg.k);
        frame_q.mean_shift <= cfg.mean_shift;
        frame_q.var_shift  <= cfg.var_shift;
        frame_q.warmup     <= cfg.warmup;
        frame_q.restart    <= cfg.restart;
        primed_q           <= cfg.enable;
        if (cfg.enable) begin
          epoch_q <= in.hdr.epoch;
        end
      end
    end
  end

  // Number the tones of the frame
  assign entry_tone = in.first ? '0 : next_tone_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_tone_q <= '0;
    end else if (in.valid) begin
      next_tone_q <= entry_tone + 1'b1;
    end
  end

  // Advance the record markers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= LATENCY; stage++) begin
        mark_q[stage] <= '0;
      end
    end else begin
      mark_q[1] <= '{valid: in.valid, first: in.valid && in.first, last: in.valid && in.last};
      for (int stage = 2; stage <= LATENCY; stage++) begin
        mark_q[stage] <= mark_q[stage-1];
      end
    end
  end

  // Advance the records
  always_ff @(posedge clk) begin
    rec_q[1] <= in;
    for (int stage = 2; stage < LATENCY; stage++) begin
      rec_q[stage] <= rec_q[stage-1];
    end
  end

  // Stage 1: judge usability and look up the fresh and re-seed bits
  assign usable_1 = (rec_q[1].hdr.win_flags[FLAG_RECONFIG:FLAG_OVERRANGE] == '0)
      && !rec_q[1].flags[FLAG_SATURATED] && !rec_q[1].flags[FLAG_RETUNE] && !rec_q[1].pulse;
  assign active_1 = mark_q[1].valid && frame_q.enable && usable_1;
  assign retune_1 = mark_q[1].valid && frame_q.enable && rec_q[1].flags[FLAG_RETUNE];
  assign pulse_1 = mark_q[1].valid && frame_q.enable && rec_q[1].pulse;

  always_comb begin
    ctl_1        = '0;
    ctl_1.tone   = read_tone;
    ctl_1.active = active_1;
    ctl_1.fresh  = refresh_1 || fresh_q[read_tone];
    ctl_1.reseed = !ctl_1.fresh && reseed_q[read_tone];
    ctl_1.frame  = frame_q;
  end

  // Clear the fresh bit of a tone that starts, and set them all at a refresh
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '1;
    end else begin
      if (mark_q[1].valid && refresh_1) begin
        fresh_q <= '1;
      end
      if (active_1) begin
        fresh_q[read_tone] <= 1'b0;
      end
    end
  end

  // Mark a retuned or pulse tone for re-seeding, and clear the mark at a refresh or a usable record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reseed_q <= '0;
    end else begin
      if (mark_q[1].valid && refresh_1) begin
        reseed_q <= '0;
      end
      if (retune_1 || pulse_1) begin
        reseed_q[read_tone] <= 1'b1;
      end else if (active_1) begin
        reseed_q[read_tone] <= 1'b0;
      end
    end
  end

  // Advance the control, taking the counts from the state word in stage 4
  always_ff @(posedge clk) begin
    ctl_q[1]      <= '0;
    ctl_q[1].tone <= entry_tone;
    ctl_q[2]      <= ctl_1;
    for (int stage = 3; stage <= LATENCY; stage++) begin
      ctl_q[stage] <= ctl_q[stage-1];
    end
    ctl_q[STAGE_STATE+1].warm    <= state_3.warm;
    ctl_q[STAGE_STATE+1].flagged <= state_3.flagged;
  end

  // Register the state word read in stage 1
  always_ff @(posedge clk) begin
    state_3 <= state_t'(bank_rdata[ctl_q[2].tone[0]]);
  end

  // Add three rows into a carry-save pair
  function automatic rows_t compress(wide_t first, wide_t second, wide_t third);
    compress.sum   = first ^ second ^ third;
    compress.carry = ((first & second) | (first & third) | (second & third)) << 1;
  endfunction

  // Running statistics of I and Q
  // The variance update is taken as v' = (e + v x 2^s_v - v) >> s_v and the comparison as the
  // sign of e - k^2 v - 1. Both sums are formed in carry-save rows from the 8 x 8 products and
  // added in three pieces over stages 6 to 8, because no stage holds a full-width carry chain.
  for (genvar part = 0; part < PARTS; part++) begin : g_part
    logic signed [     VALUE_BITS-1:0] value_3;
    logic        [    HALF_BITS-1:0] average_low_3;
    logic signed [      MEAN_BITS-1:0] mean_q            [STAGE_STATE+1:STAGE_DECIDE];
    logic        [       VAR_BITS-1:0] var_q             [STAGE_STATE+1:STAGE_DECIDE];

    logic        [      HALF_BITS:0] diff_low_4;
    logic        [      HALF_BITS:0] negated_low_4;
    logic        [     MEAN_SPLIT:0] mean_delta_low_4;
    logic signed [VALUE_BITS-1:VALUE_SPLIT] value_high_4;
    logic        [    HALF_BITS-1:0] average_high_4;
    logic signed [      HALF_BITS:0] diff_high_4;
    logic        [    HALF_BITS-1:0] negated_high_4;

    logic        [     VALUE_BITS-1:0] magnitude_4;
    (* keep *) logic [BYTE_BITS-1:0] square_byte_5 [VALUE_BYTES];
    (* keep *) logic [BYTE_BITS-1:0] cross_row_5 [CROSSES];
    (* keep *) logic [BYTE_BITS-1:0] cross_column_5 [CROSSES];
    (* keep *) logic [K2_BITS-1:0] k2_5 [VAR_BYTES];
    logic signed [      STEP_BITS-1:0] mean_delta_5;

    logic        [   PRODUCT_BITS-1:0] square_6          [VALUE_BYTES];
    logic        [   PRODUCT_BITS-1:0] cross_6           [CROSSES];
    logic        [   PRODUCT_BITS-1:0] limit_piece_6     [VAR_BYTES];
    wide_t                             scaled_6;
    logic signed [      MEAN_BITS-1:0] mean_step_6;
    wide_t                             squares_6;
    wide_t                             cross_near_6;
    wide_t                             cross_mid_6;
    wide_t                             cross_far_6;
    wide_t                             limit_even_6;
    wide_t                             limit_odd_6;
    rows_t                             energy_6;
    rows_t                             update_part_6;
    rows_t                             update_more_6;
    rows_t                             update_rows_6;
    rows_t                             test_part_6;
    rows_t                             test_more_6;
    rows_t                             test_rows_6;

    logic        [      CHUNK_LOW-1:0] update_low_7;
    logic                              update_carry_7;
    logic        [SUM_BITS-1:CHUNK_LOW] update_sum_row_7;
    logic        [SUM_BITS-1:CHUNK_LOW] update_carry_row_7;
    logic                              test_carry_7;
    logic        [SUM_BITS-1:CHUNK_LOW] test_sum_row_7;
    logic        [SUM_BITS-1:CHUNK_LOW] test_carry_row_7;
    logic        [     MEAN_SPLIT:0] mean_update_low_7;
    logic        [ MEAN_HIGH_BITS-1:0] mean_step_high_7;

    logic        [     CHUNK_HIGH-1:0] update_low_8;
    logic                              update_carry_8;
    logic        [SUM_BITS-1:CHUNK_HIGH] update_sum_row_8;
    logic        [SUM_BITS-1:CHUNK_HIGH] update_carry_row_8;
    logic                              test_carry_8;
    logic        [SUM_BITS-1:CHUNK_HIGH] test_sum_row_8;
    logic        [SUM_BITS-1:CHUNK_HIGH] test_carry_row_8;
    logic        [      MEAN_BITS-1:0] mean_update_8;

    wide_t                             update_9;
    logic                              over_9_q;
    logic        [      MEAN_BITS-1:0] mean_update_9;
    logic signed [     VALUE_BITS-1:0] value_9;
    logic        [       VAR_BITS-1:0] var_update_9;

    // Pick the inputs of this part
    assign value_3   = (part == PART_I) ? rec_q[STAGE_STATE].i : rec_q[STAGE_STATE].q;
    assign average_low_3 = state_3.mean[part][FRACTION_BITS+:HALF_BITS];
    assign value_9   = (part == PART_I) ? rec_q[LATENCY-1].i : rec_q[LATENCY-1].q;

    // Carry the mean and variance read from the RAM
    always_ff @(posedge clk) begin
      mean_q[STAGE_STATE+1] <= state_3.mean[part];
      var_q[STAGE_STATE+1]  <= state_3.variance[part];
      for (int stage = STAGE_STATE + 2; stage <= STAGE_DECIDE; stage++) begin
        mean_q[stage] <= mean_q[stage-1];
        var_q[stage]  <= var_q[stage-1];
      end
    end

    // Stage 3: low halves of x - a, a - x and x 2^8 - m
    always_ff @(posedge clk) begin
      diff_low_4 <= {1'b0, value_3[HALF_BITS-1:0]} - {1'b0, average_low_3};
      negated_low_4 <= {1'b0, average_low_3} - {1'b0, value_3[HALF_BITS-1:0]};
      mean_delta_low_4 <= {1'b0, value_3[VALUE_SPLIT-1:0], FRACTION_BITS'(0)}
          - {1'b0, state_3.mean[part][MEAN_SPLIT-1:0]};
      value_high_4 <= value_3[VALUE_BITS-1:VALUE_SPLIT];
    end

    // High halves of the differences
    assign average_high_4 = mean_q[STAGE_STATE+1][MEAN_BITS-1-:HALF_BITS];
    assign diff_high_4 = {value_high_4[VALUE_BITS-1], value_high_4[VALUE_BITS-1:HALF_BITS]}
        - {average_high_4[HALF_BITS-1], average_high_4}
        - (HALF_BITS + 1)'(diff_low_4[HALF_BITS]);
    assign negated_high_4 = average_high_4 - value_high_4[VALUE_BITS-1:HALF_BITS]
        - HALF_BITS'(negated_low_4[HALF_BITS]);

    // |d| with d saturated to 32 bits
    always_comb begin
      if (diff_high_4[HALF_BITS] != diff_high_4[HALF_BITS-1]) begin
        magnitude_4 = diff_high_4[HALF_BITS] ? MAGNITUDE_UNDER : MAGNITUDE_OVER;
      end else if (diff_high_4[HALF_BITS-1]) begin
        magnitude_4 = {negated_high_4, negated_low_4[HALF_BITS-1:0]};
      end else begin
        magnitude_4 = {diff_high_4[HALF_BITS-1:0], diff_low_4[HALF_BITS-1:0]};
      end
    end

    // Stage 4: one copy of each multiplier operand per product, and the whole mean step
    // Keep the copies apart, because synthesis joins equal registers and a joined one drives up
    // to 128 gates, which costs a third of the cycle.
    always_ff @(posedge clk) begin
      for (int row = 0; row < VALUE_BYTES; row++) begin
        square_byte_5[row] <= magnitude_4[row*BYTE_BITS+:BYTE_BITS];
        for (int column = row + 1; column < VALUE_BYTES; column++) begin
          cross_row_5[row*(2*VALUE_BYTES-row-1)/2+column-row-1] <=
              magnitude_4[row*BYTE_BITS+:BYTE_BITS];
          cross_column_5[row*(2*VALUE_BYTES-row-1)/2+column-row-1] <=
              magnitude_4[column*BYTE_BITS+:BYTE_BITS];
        end
      end
      for (int piece = 0; piece < VAR_BYTES; piece++) begin
        k2_5[piece] <= ctl_q[STAGE_STATE+1].frame.k2;
      end
      mean_delta_5 <= {
        (MEAN_HIGH_BITS + 1)'({value_high_4[VALUE_BITS-1], value_high_4})
            - (MEAN_HIGH_BITS + 1)'(mean_q[STAGE_STATE+1] >>> MEAN_SPLIT)
            - (MEAN_HIGH_BITS + 1)'(mean_delta_low_4[MEAN_SPLIT]),
        mean_delta_low_4[MEAN_SPLIT-1:0]
      };
    end

    // Stage 5: byte products of |d| and of k^2 with v, v 2^s_v and the shifted mean step
    always_ff @(posedge clk) begin
      for (int row = 0; row < VALUE_BYTES; row++) begin
        square_6[row] <= square_byte_5[row] * square_byte_5[row];
      end
      for (int index = 0; index < CROSSES; index++) begin
        cross_6[index] <= cross_row_5[index] * cross_column_5[index];
      end
      for (int piece = 0; piece < VAR_BYTES; piece++) begin
        limit_piece_6[piece] <= PRODUCT_BITS'(k2_5[piece])
            * PRODUCT_BITS'(BYTE_BITS'(var_q[STAGE_STATE+2] >> (piece * BYTE_BITS)));
      end
      scaled_6 <= SUM_BITS'(var_q[STAGE_STATE+2]) << ctl_q[STAGE_STATE+2].frame.var_shift;
      mean_step_6 <= MEAN_BITS'(mean_delta_5 >>> ctl_q[STAGE_STATE+2].frame.mean_shift);
    end

    // Line up the products, the crosses counting twice
    always_comb begin
      squares_6 = '0;
      limit_even_6 = '0;
      limit_odd_6 = '0;
      for (int row = 0; row < VALUE_BYTES; row++) begin
        squares_6[row*PRODUCT_BITS+:PRODUCT_BITS] = square_6[row];
      end
      for (int piece = 0; piece < VAR_BYTES; piece += 2) begin
        limit_even_6[piece*BYTE_BITS+:PRODUCT_BITS] = limit_piece_6[piece];
        limit_odd_6[(piece+1)*BYTE_BITS+:PRODUCT_BITS] = limit_piece_6[piece+1];
      end
    end

    assign cross_near_6 = SUM_BITS'({cross_6[2], cross_6[0]}) << (BYTE_BITS + 1);
    assign cross_mid_6 = SUM_BITS'({cross_6[4], cross_6[1]}) << (2 * BYTE_BITS + 1);
    assign cross_far_6 = SUM_BITS'({cross_6[5], cross_6[3]}) << (3 * BYTE_BITS + 1);

    // Reduce e + v 2^s_v - v and e - k^2 v - 1 to two rows each
    assign energy_6 = compress(squares_6, cross_near_6, cross_mid_6);
    assign update_part_6 = compress(cross_far_6, scaled_6, ~SUM_BITS'(var_q[STAGE_STATE+3]));
    assign update_more_6 = compress(energy_6.sum, energy_6.carry, update_part_6.sum);
    assign update_rows_6 = compress(update_more_6.sum, update_more_6.carry, update_part_6.carry);
    assign test_part_6 = compress(cross_far_6, ~limit_even_6, ~limit_odd_6);
    assign test_more_6 = compress(energy_6.sum, energy_6.carry, test_part_6.sum);
    assign test_rows_6 = compress(test_more_6.sum, test_more_6.carry, test_part_6.carry);

    // Stage 6: low piece of both sums, the +1 of each negation entering as the carry
    always_ff @(posedge clk) begin
      {update_carry_7, update_low_7} <= (CHUNK_LOW + 1)'(update_rows_6.sum[CHUNK_LOW-1:0])
          + (CHUNK_LOW + 1)'(update_rows_6.carry[CHUNK_LOW-1:0]) + 1'b1;
      update_sum_row_7 <= update_rows_6.sum[SUM_BITS-1:CHUNK_LOW];
      update_carry_row_7 <= update_rows_6.carry[SUM_BITS-1:CHUNK_LOW];
      test_carry_7 <= 1'(((CHUNK_LOW + 1)'(test_rows_6.sum[CHUNK_LOW-1:0])
          + (CHUNK_LOW + 1)'(test_rows_6.carry[CHUNK_LOW-1:0]) + 1'b1) >> CHUNK_LOW);
      test_sum_row_7 <= test_rows_6.sum[SUM_BITS-1:CHUNK_LOW];
      test_carry_row_7 <= test_rows_6.carry[SUM_BITS-1:CHUNK_LOW];
      mean_update_low_7 <= {1'b0, mean_q[STAGE_STATE+3][MEAN_SPLIT-1:0]}
          + {1'b0, mean_step_6[MEAN_SPLIT-1:0]};
      mean_step_high_7 <= mean_step_6[MEAN_BITS-1:MEAN_SPLIT];
    end

    // Stage 7: middle piece of both sums and the high half of the new mean
    always_ff @(posedge clk) begin
      {update_carry_8, update_low_8} <= {
        (CHUNK_MID_BITS + 1)'(update_sum_row_7[CHUNK_HIGH-1:CHUNK_LOW])
            + (CHUNK_MID_BITS + 1)'(update_carry_row_7[CHUNK_HIGH-1:CHUNK_LOW])
            + (CHUNK_MID_BITS + 1)'(update_carry_7),
        update_low_7
      };
      update_sum_row_8 <= update_sum_row_7[SUM_BITS-1:CHUNK_HIGH];
      update_carry_row_8 <= update_carry_row_7[SUM_BITS-1:CHUNK_HIGH];
      test_carry_8 <= 1'(((CHUNK_MID_BITS + 1)'(test_sum_row_7[CHUNK_HIGH-1:CHUNK_LOW])
          + (CHUNK_MID_BITS + 1)'(test_carry_row_7[CHUNK_HIGH-1:CHUNK_LOW])
          + (CHUNK_MID_BITS + 1)'(test_carry_7)) >> CHUNK_MID_BITS);
      test_sum_row_8 <= test_sum_row_7[SUM_BITS-1:CHUNK_HIGH];
      test_carry_row_8 <= test_carry_row_7[SUM_BITS-1:CHUNK_HIGH];
      mean_update_8 <= {
        MEAN_HIGH_BITS'(mean_q[STAGE_STATE+4] >> MEAN_SPLIT) + mean_step_high_7
            + MEAN_HIGH_BITS'(mean_update_low_7[MEAN_SPLIT]),
        mean_update_low_7[MEAN_SPLIT-1:0]
      };
    end

    // Stage 8: high piece of both sums, e > k^2 v when e - k^2 v - 1 is not negative
    always_ff @(posedge clk) begin
      update_9 <= {
        update_sum_row_8 + update_carry_row_8 + CHUNK_TOP_BITS'(update_carry_8), update_low_8
      };
      over_9_q <= !1'((test_sum_row_8 + test_carry_row_8 + CHUNK_TOP_BITS'(test_carry_8))
          >> (CHUNK_TOP_BITS - 1));
      mean_update_9 <= mean_update_8;
    end

    assign over_9[part] = over_9_q;
    assign var_update_9 = VAR_BITS'(update_9 >> ctl_q[STAGE_DECIDE].frame.var_shift);
    assign mean_value_9[part] = VALUE_BITS'(mean_q[STAGE_DECIDE] >>> FRACTION_BITS);

    // Stage 9: pick the new mean and variance, a re-seed keeping the variance
    always_ff @(posedge clk) begin
      if (decision.start || decision.reseed) begin
        mean_next_10[part] <= {value_9, FRACTION_BITS'(0)};
      end else if (decision.update) begin
        mean_next_10[part] <= mean_update_9;
      end else begin
        mean_next_10[part] <= mean_q[STAGE_DECIDE];
      end
      if (decision.start) begin
        var_next_10[part] <= '0;
      end else if (decision.update) begin
        var_next_10[part] <= var_update_9;
      end else begin
        var_next_10[part] <= var_q[STAGE_DECIDE];
      end
    end
  end

  // Stage 9: decide the tone's outcome
  assign flagged_9 = over_9 != '0;
  assign restart_9 = (ctl_q[STAGE_DECIDE].frame.restart != '0)
      && (flag_count_9 >= ctl_q[STAGE_DECIDE].frame.restart);
  assign flag_count_9 = (ctl_q[STAGE_DECIDE].flagged == COUNT_MAX) ? COUNT_MAX
      : ctl_q[STAGE_DECIDE].flagged + 1'b1;

  always_comb begin
    decision = '0;
    decision.warm = ctl_q[STAGE_DECIDE].warm;
    decision.flagged = ctl_q[STAGE_DECIDE].flagged;
    if (mark_q[STAGE_DECIDE].valid && ctl_q[STAGE_DECIDE].active) begin
      decision.write = 1'b1;
      if (ctl_q[STAGE_DECIDE].fresh) begin
        decision.start   = 1'b1;
        decision.warmup  = 1'b1;
        decision.warm    = ctl_q[STAGE_DECIDE].frame.warmup - 1'b1;
        decision.flagged = '0;
      end else if (ctl_q[STAGE_DECIDE].reseed) begin
        decision.reseed  = 1'b1;
        decision.flagged = '0;
      end else if (ctl_q[STAGE_DECIDE].warm != '0) begin
        decision.update = 1'b1;
        decision.warmup = 1'b1;
        decision.warm   = ctl_q[STAGE_DECIDE].warm - 1'b1;
      end else if (!flagged_9) begin
        decision.update  = 1'b1;
        decision.flagged = '0;
      end else begin
        decision.glitch = 1'b1;
        if (restart_9) begin
          decision.start   = 1'b1;
          decision.warmup  = 1'b1;
          decision.warm    = ctl_q[STAGE_DECIDE].frame.warmup - 1'b1;
          decision.flagged = '0;
        end else begin
          decision.flagged     = flag_count_9;
          decision.substituted = ctl_q[STAGE_DECIDE].frame.substitute;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writeback_10 <= '0;
    end else begin
      writeback_10 <= '{
          write: decision.write,
          glitch: decision.glitch,
          warm: decision.warm,
          flagged: decision.flagged
      };
    end
  end

  // Stage 9: merge the flag byte and substitute the means
  always_ff @(posedge clk) begin
    out_q <= rec_q[LATENCY-1];
    out_q.flags <= {
      rec_q[LATENCY-1].flags[FLAG_RETUNE],
      decision.warmup,
      decision.substituted,
      decision.glitch,
      rec_q[LATENCY-1].flags[FLAG_SATURATED],
      rec_q[LATENCY-1].hdr.win_flags[FLAG_RECONFIG:FLAG_OVERRANGE]
    };
    if (decision.substituted) begin
      out_q.i <= mean_value_9[PART_I];
      out_q.q <= mean_value_9[PART_Q];
    end
  end

  // Drive the record out
  always_comb begin
    out       = out_q;
    out.valid = mark_q[LATENCY].valid;
    out.first = mark_q[LATENCY].first;
    out.last  = mark_q[LATENCY].last;
  end

  assign events.glitch = mark_q[LATENCY].valid && writeback_10.glitch;

  // Stage 10: write the new state back
  always_comb begin
    write_state         = '0;
    write_state.warm    = writeback_10.warm;
    write_state.flagged = writeback_10.flagged;
    for (int part = 0; part < PARTS; part++) begin
      write_state.mean[part]     = mean_next_10[part];
      write_state.variance[part] = var_next_10[part];
    end
  end

  assign read_tone  = ctl_q[STAGE_READ].tone;
  assign write_tone = ctl_q[STAGE_WRITE].tone;

  // Share each bank between the read of stage 1 and the write-back of stage 10
  // A write-back that meets a read of its bank waits one cycle in the bank's holding register.
  // This happens only when a frame starts within 9 cycles of the previous one after an odd gap.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign read_here[bank] = active_1 && (read_tone[0] == 1'(bank));
    assign write_here[bank] = writeback_10.write && (write_tone[0] == 1'(bank));
    assign bank_en[bank] = read_here[bank] || write_here[bank] || hold_valid_q[bank];
    assign bank_we[bank] = !read_here[bank] && (write_here[bank] || hold_valid_q[bank]);

    always_comb begin
      if (read_here[bank]) begin
        bank_addr[bank]  = read_tone[TONE_BITS-1:1];
        bank_wdata[bank] = write_state;
      end else if (hold_valid_q[bank]) begin
        bank_addr[bank]  = hold_addr_q[bank];
        bank_wdata[bank] = hold_data_q[bank];
      end else begin
        bank_addr[bank]  = write_tone[TONE_BITS-1:1];
        bank_wdata[bank] = write_state;
      end
    end

    // Hold a write-back that met a read
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_valid_q[bank] <= 1'b0;
      end else begin
        hold_valid_q[bank] <= read_here[bank] && write_here[bank];
      end
    end

    always_ff @(posedge clk) begin
      if (read_here[bank] && write_here[bank]) begin
        hold_addr_q[bank] <= write_tone[TONE_BITS-1:1];
        hold_data_q[bank] <= write_state;
      end
    end

    tbx_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(STATE_BITS)
    ) u_state (
        .clk  (clk),
        .en   (bank_en[bank]),
        .we   (bank_we[bank]),
        .addr (bank_addr[bank]),
        .wdata(bank_wdata[bank]),
        .rdata(bank_rdata[bank])
    );
  end

`ifndef SYNTHESIS
  // Gate the checks through a net of their own, so that lint sees rst_n as asynchronous only
  logic checks_off;
  assign checks_off = !rst_n;

  logic [TONE_INDEX_BITS:0] tone_count_q;

  // Count records of the frame in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tone_count_q <= '0;
    end else if (in.valid) begin
      tone_count_q <= in.last ? '0 : tone_count_q + 1'b1;
    end
  end

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (checks_off) in.valid |-> ##LATENCY out.valid)
  else $error("tbx_qmon: record lost in the pipeline");

  a_no_extra_record :
  assert property (@(posedge clk) disable iff (checks_off) !in.valid |-> ##LATENCY !out.valid)
  else $error("tbx_qmon: record appeared in the pipeline");

  a_same_record :
  assert property (@(posedge clk) disable iff (checks_off)
    in.valid |-> ##LATENCY (out.first == $past(
      in.first, LATENCY
  ) && out.last == $past(
      in.last, LATENCY
  ) && out.hdr == $past(
      in.hdr, LATENCY
  ) && out.offset == $past(
      in.offset, LATENCY
  )))
  else $error("tbx_qmon: record header, offset or markers changed");

  a_contiguous :
  assert property (@(posedge clk) disable iff (checks_off)
    in.valid && !in.last |=> in.valid && !in.first)
  else $error("tbx_qmon: gap inside a frame");

  a_first_at_tone_zero :
  assert property (@(posedge clk) disable iff (checks_off)
    in.valid |-> (in.first == (tone_count_q == 0)))
  else $error("tbx_qmon: first marker away from tone 0");

  a_last_at_final_tone :
  assert property (@(posedge clk) disable iff (checks_off)
    in.valid |-> (in.last == (tone_count_q == (TONE_INDEX_BITS + 1)'(TONES - 1))))
  else $error("tbx_qmon: last marker away from the final tone");

  a_retune_passes :
  assert property (@(posedge clk) disable iff (checks_off)
    in.valid |-> ##LATENCY out.flags[FLAG_RETUNE] == $past(
      in.flags[FLAG_RETUNE], LATENCY
  ))
  else $error("tbx_qmon: retune bit changed");

  a_pulse_passes :
  assert property (@(posedge clk) disable iff (checks_off)
    in.valid |-> ##LATENCY out.pulse == $past(
      in.pulse, LATENCY
  ))
  else $error("tbx_qmon: pulse bit changed");

  a_substitute_with_glitch :
  assert property (@(posedge clk) disable iff (checks_off)
    out.valid && out.flags[FLAG_SUBSTITUTED] |-> out.flags[FLAG_GLITCH])
  else $error("tbx_qmon: substituted without a glitch");

  a_warmup_not_substituted :
  assert property (@(posedge clk) disable iff (checks_off)
    out.valid |-> !(out.flags[FLAG_WARMUP] && out.flags[FLAG_SUBSTITUTED]))
  else $error("tbx_qmon: substituted while warming up");

  a_unusable_untouched :
  assert property (@(posedge clk) disable iff (checks_off)
    out.valid && (out.flags[FLAG_SATURATED:FLAG_OVERRANGE] != '0 || out.flags[FLAG_RETUNE])
        |-> out.flags[FLAG_WARMUP:FLAG_GLITCH] == '0 && out.i == $past(
      in.i, LATENCY
  ) && out.q == $past(
      in.q, LATENCY
  ))
  else $error("tbx_qmon: flagged window judged");

  a_pulse_untouched :
  assert property (@(posedge clk) disable iff (checks_off)
    out.valid && out.pulse |-> out.flags[FLAG_WARMUP:FLAG_GLITCH] == '0 && !events.glitch
        && out.i == $past(
      in.i, LATENCY
  ) && out.q == $past(
      in.q, LATENCY
  ))
  else $error("tbx_qmon: pulse record judged or changed");

  a_write_after_read :
  assert property (@(posedge clk) disable iff (checks_off) writeback_10.write |-> $past(
      active_1, READ_TO_WRITE
  ) && write_tone == $past(
      read_tone, READ_TO_WRITE
  ))
  else $error("tbx_qmon: write-back address differs from the read");

  // Re-seed rule
  logic reseed_out;
  assign reseed_out = mark_q[LATENCY].valid && ctl_q[LATENCY].active && ctl_q[LATENCY].reseed;

  a_retune_marks :
  assert property (@(posedge clk) disable iff (checks_off) retune_1 |=> reseed_q[$past(
      read_tone
  )])
  else $error("tbx_qmon: retuned record left no re-seed mark");

  a_pulse_marks :
  assert property (@(posedge clk) disable iff (checks_off) pulse_1 |=> reseed_q[$past(
      read_tone
  )])
  else $error("tbx_qmon: pulse record left no re-seed mark");

  a_pulse_keeps_state :
  assert property (@(posedge clk) disable iff (checks_off)
    mark_q[1].valid && rec_q[1].pulse |-> !active_1)
  else $error("tbx_qmon: pulse record taken as usable");

  a_usable_clears_mark :
  assert property (@(posedge clk) disable iff (checks_off) active_1 |=> !reseed_q[$past(
      read_tone
  )])
  else $error("tbx_qmon: usable record left its re-seed mark");

  a_refresh_clears_marks :
  assert property (@(posedge clk) disable iff (checks_off)
    mark_q[1].valid && refresh_1 |=> (reseed_q & ~(TONES'(1) << $past(
      read_tone
  ))) == '0)
  else $error("tbx_qmon: re-seed mark kept across a refresh");

  a_mark_only_when_enabled :
  assert property (@(posedge clk) disable iff (checks_off)
    mark_q[1].valid && !frame_q.enable |=> $stable(
      reseed_q
  ))
  else $error("tbx_qmon: re-seed mark changed while disabled");

  a_fresh_over_reseed :
  assert property (@(posedge clk) disable iff (checks_off)
    mark_q[STAGE_DECIDE].valid && ctl_q[STAGE_DECIDE].fresh |-> !decision.reseed)
  else $error("tbx_qmon: fresh tone re-seeded");

  a_reseed_record_untouched :
  assert property (@(posedge clk) disable iff (checks_off)
    reseed_out |-> out.flags[FLAG_WARMUP:FLAG_GLITCH] == '0 && !events.glitch && out.i == $past(
      in.i, LATENCY
  ) && out.q == $past(
      in.q, LATENCY
  ))
  else $error("tbx_qmon: re-seeded record judged or changed");

  // Compare the re-seeded state word with the word read in stage 3 and the record's values
  logic [PARTS-1:0][VALUE_BITS-1:0] reseed_value_check;
  assign reseed_value_check[PART_I] = rec_q[STAGE_STATE].i;
  assign reseed_value_check[PART_Q] = rec_q[STAGE_STATE].q;

  a_reseed_state :
  assert property (@(posedge clk) disable iff (checks_off)
    reseed_out |-> writeback_10.write && write_state.flagged == '0 && write_state.warm == $past(
      state_3.warm, STAGE_WRITE - STAGE_STATE
  ) && write_state.variance == $past(
      state_3.variance, STAGE_WRITE - STAGE_STATE
  ) && write_state.mean[PART_I] == {
    $past(reseed_value_check[PART_I], STAGE_WRITE - STAGE_STATE), FRACTION_BITS'(0)
  } && write_state.mean[PART_Q] == {
    $past(reseed_value_check[PART_Q], STAGE_WRITE - STAGE_STATE), FRACTION_BITS'(0)
  })
  else $error("tbx_qmon: re-seed wrote other than x 2^8, the old variance and w, and f = 0");

  // Check the pipelined arithmetic against the formulas written whole
  // Keep every value that $past samples in these module-level arrays, not in the generate block.
  // The coverage build's Verilator 5.052 takes $past of a net declared inside a generate loop from
  // the loop's first iteration, so the Q checks would compare against the I formulas.
  logic [PARTS-1:0][VALUE_BITS-1:0] magnitude_check;
  logic [PARTS-1:0]                 over_check;
  logic [PARTS-1:0][  VAR_BITS-1:0] variance_check;
  logic [PARTS-1:0][ MEAN_BITS-1:0] mean_check;

  for (genvar part = 0; part < PARTS; part++) begin : g_part_check
    logic signed [VALUE_BITS:0] diff_whole;
    logic [2*VALUE_BITS-1:0] energy_whole;
    logic [K2_BITS+VAR_BITS-1:0] limit_whole;
    logic signed [2*VALUE_BITS:0] step_whole;
    logic judged;

    // Take d, |d| and m' from the inputs of stage 3
    assign diff_whole = (VALUE_BITS + 1)'(g_part[part].value_3)
        - (VALUE_BITS + 1)'($signed(state_3.mean[part]) >>> FRACTION_BITS);
    assign magnitude_check[part] = (diff_whole > (VALUE_BITS + 1)'($signed(MAGNITUDE_OVER)))
        ? MAGNITUDE_OVER
        : (diff_whole < -(VALUE_BITS + 1)'($signed(MAGNITUDE_OVER))) ? MAGNITUDE_UNDER
        : (diff_whole < 0) ? VALUE_BITS'(-diff_whole) : VALUE_BITS'(diff_whole);
    assign mean_check[part] = MEAN_BITS'($signed(state_3.mean[part]) + ((STEP_BITS'($signed({
      g_part[part].value_3, FRACTION_BITS'(0)
    })) - STEP_BITS'($signed(state_3.mean[part]))) >>> ctl_q[STAGE_STATE].frame.mean_shift));

    // Take e, k^2 v and v' from |d| and v in stage 4
    assign energy_whole = (2 * VALUE_BITS)'(g_part[part].magnitude_4)
        * (2 * VALUE_BITS)'(g_part[part].magnitude_4);
    assign limit_whole = (K2_BITS + VAR_BITS)'(ctl_q[STAGE_STATE+1].frame.k2)
        * (K2_BITS + VAR_BITS)'(g_part[part].var_q[STAGE_STATE+1]);
    assign over_check[part] = (K2_BITS + VAR_BITS)'(energy_whole) > limit_whole;
    assign step_whole = ($signed({1'b0, energy_whole})
        - $signed({2'b0, g_part[part].var_q[STAGE_STATE+1]}))
        >>> ctl_q[STAGE_STATE+1].frame.var_shift;
    assign variance_check[part] = VAR_BITS'($signed({2'b0, g_part[part].var_q[STAGE_STATE+1]})
        + step_whole);

    // Only a tone that is not fresh holds a state read from the RAM
    assign judged = mark_q[STAGE_DECIDE].valid && ctl_q[STAGE_DECIDE].active
        && !ctl_q[STAGE_DECIDE].fresh;

    a_magnitude :
    assert property (@(posedge clk) disable iff (checks_off)
      mark_q[STAGE_STATE+1].valid && ctl_q[STAGE_STATE+1].active
          && !ctl_q[STAGE_STATE+1].fresh |-> g_part[part].magnitude_4 == $past(
        magnitude_check[part]
    ))
    else $error("tbx_qmon: |d| of part %0d differs from the saturated difference", part);

    a_comparison :
    assert property (@(posedge clk) disable iff (checks_off) judged |-> over_9[part] == $past(
        over_check[part], STAGE_DECIDE - STAGE_STATE - 1
    ))
    else $error("tbx_qmon: comparison of part %0d differs from e > k^2 v", part);

    a_variance_update :
    assert property (@(posedge clk) disable iff (checks_off)
      judged |-> g_part[part].var_update_9 == $past(
        variance_check[part], STAGE_DECIDE - STAGE_STATE - 1
    ))
    else $error("tbx_qmon: variance update of part %0d differs from v + ((e - v) >>> s_v)", part);

    a_mean_update :
    assert property (@(posedge clk) disable iff (checks_off)
      judged |-> g_part[part].mean_update_9 == $past(
        mean_check[part], STAGE_DECIDE - STAGE_STATE
    ))
    else $error("tbx_qmon: mean update of part %0d differs from m + ((x 2^8 - m) >>> s_m)", part);
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_check
    a_read_write_apart :
    assert property (@(posedge clk) disable iff (checks_off) read_here[bank] |-> !bank_we[bank])
    else $error("tbx_qmon: read and write of bank %0d in one cycle", bank);

    a_hold_drains :
    assert property (@(posedge clk) disable iff (checks_off)
      hold_valid_q[bank] |-> !read_here[bank] && !write_here[bank])
    else $error("tbx_qmon: held write-back of bank %0d blocked", bank);
  end
`endif

endmodule
