// Converter front end

module tbx_adcfe
  import tbx_pkg::*;
#(
    // The front end is the same in every build
    /* verilator lint_off UNUSEDPARAM */
    parameter cfg_t CFG   = CFG_PRODUCT,
    /* verilator lint_on UNUSEDPARAM */
    parameter type  req_t = fe_cfg_t,
    parameter type  rsp_t = fe_out_t
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // The count and the settled flag are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  tick_t                              tick,
    /* verilator lint_on UNUSEDSIGNAL */
    input  req_t                               cfg,
    input  conv_word_t                         adc,
    input  logic       [SAMPLES_PER_CYCLE-1:0] adc_ovr,
    input  conv_word_t                         loopback,
    output rsp_t                               out,
    output fe_status_t                         status,
    output logic                               ovr_event
);

  localparam int unsigned LANES = SAMPLES_PER_CYCLE;
  localparam int unsigned PAIR_BITS = SAMPLE_BITS + 1;
  localparam int unsigned QUAD_BITS = SAMPLE_BITS + 2;
  localparam int unsigned SUM8_BITS = SAMPLE_BITS + 3;
  localparam int unsigned EST_BITS = 32;
  localparam int unsigned EST_FRAC = 16;
  localparam int unsigned SUM8_SHIFT = EST_FRAC - $clog2(DECIMATION);
  localparam int unsigned SHIFT_BITS = 4;
  localparam int unsigned PROD_BITS = 2 * SAMPLE_BITS;
  localparam int unsigned IQ_FRAC = 14;
  localparam int unsigned IQ_SUM_BITS = PROD_BITS + 1;
  localparam int unsigned PAIRS = SAMPLES_PER_CYCLE / 2;
  localparam int unsigned COEF_BITS = 16;
  localparam int unsigned BYTE_BITS = 8;
  localparam int unsigned BYTES = COEF_BITS / BYTE_BITS;
  localparam int unsigned PIECE_BITS = 2 * BYTE_BITS + 1;
  localparam int unsigned EST_SPLIT = EST_BITS / 2;
  localparam int unsigned PARTS = 2;
  localparam int unsigned ESTIMATES = 2 * PARTS;

  // Stages are counted from the ports. Stages 3 to 6 only hold the samples
  // until the estimate of their channel sample is ready.
  localparam int unsigned STAGE_SELECT = 2;
  localparam int unsigned STAGE_SUM = 5;
  localparam int unsigned STAGE_OFFSET = 6;
  localparam int unsigned STAGE_MULTIPLY = 7;
  localparam int unsigned STAGE_ROUND = 9;
  localparam int unsigned STAGE_OUT = 10;

  localparam logic signed [EST_BITS-1:0] EST_HALF = EST_BITS'(1) <<< (EST_FRAC - 1);
  localparam logic signed [IQ_SUM_BITS-1:0] IQ_HALF = IQ_SUM_BITS'(1) <<< (IQ_FRAC - 1);
  typedef logic signed [SAMPLE_BITS-1:0] sample_t;
  typedef logic [EST_BITS-1:0] est_t;
  typedef logic signed [BYTE_BITS:0] byte_t;
  typedef logic signed [PIECE_BITS-1:0] piece_t;

  // Take one byte of a word, the upper byte with its sign
  function automatic byte_t byte_of(input logic [COEF_BITS-1:0] word, input int unsigned index);
    if (index == BYTES - 1) begin
      return byte_t'($signed(word[index*BYTE_BITS+:BYTE_BITS]));
    end
    return byte_t'({1'b0, word[index*BYTE_BITS+:BYTE_BITS]});
  endfunction

  // Control travelling with the samples
  logic        [       STAGE_OUT:1] valid_q;
  logic        [       STAGE_OUT:1] first_q;
  logic        [       STAGE_OUT:1] parity_q;
  logic        [    STAGE_OFFSET:2] before_load_q;
  logic        [         LANES-1:0] ovr_q          [                 1:STAGE_OUT];
  req_t                             cfg_q          [               1:STAGE_ROUND];

  // Samples
  conv_word_t                       adc_q;
  conv_word_t                       loop_q;
  conv_word_t                       sel_x;
  logic        [         LANES-1:0] sel_ovr;
  conv_word_t                       wait_q         [   STAGE_SELECT:STAGE_OFFSET];
  conv_word_t                       x1_q;
  conv_word_t                       x1_hold_q      [STAGE_MULTIPLY+1:STAGE_ROUND];
  (* keep *)
  logic signed [     COEF_BITS-1:0] gain_q         [         LANES][BYTES];
  (* keep *)
  logic signed [     COEF_BITS-1:0] phase_q        [         LANES][BYTES];
  piece_t                           gain_part_q    [LANES][BYTES][BYTES];
  piece_t                           phase_part_q   [LANES][BYTES][BYTES];
  logic signed [   IQ_SUM_BITS-1:0] iq_sum_q       [                       LANES];
  conv_word_t                       x2_q;

  // Offset estimate
  logic signed [     PAIR_BITS-1:0] pair_re_q      [                       PAIRS];
  logic signed [     PAIR_BITS-1:0] pair_im_q      [                       PAIRS];
  logic signed [     QUAD_BITS-1:0] quad_re_q;
  logic signed [     QUAD_BITS-1:0] quad_im_q;
  logic signed [     QUAD_BITS-1:0] quad_prev_re_q;
  logic signed [     QUAD_BITS-1:0] quad_prev_im_q;
  logic signed [     SUM8_BITS-1:0] sum8_re_q;
  logic signed [     SUM8_BITS-1:0] sum8_im_q;
  logic        [    SHIFT_BITS-1:0] shift;
  logic        [      EST_BITS-1:0] low_mask;
  logic signed [      EST_BITS-1:0] target         [                       PARTS];
  logic signed [      EST_BITS-1:0] est_part       [                       PARTS];
  est_t                             target_q       [                       PARTS];
  est_t                             est_shift_q    [                       PARTS];
  logic        [         PARTS-1:0] borrow_q;
  est_t                             est_now        [                   ESTIMATES];
  est_t                             est_next       [                   ESTIMATES];
  logic signed [      EST_BITS-1:0] est_re_q;
  logic signed [      EST_BITS-1:0] est_im_q;
  logic signed [      EST_BITS-1:0] est_half_re_q;
  logic signed [      EST_BITS-1:0] est_half_im_q;
  logic                             est_update;
  sample_t                          offset_re;
  sample_t                          offset_im;
  logic                             ovr_event_q;

  // Capture the ports
  always_ff @(posedge clk) begin
    adc_q  <= adc;
    loop_q <= loopback;
  end

  // Select the input
  for (genvar lane = 0; lane < LANES; lane++) begin : g_select
    logic signed [PAIR_BITS-1:0] both_re;
    logic signed [PAIR_BITS-1:0] both_im;
    logic                        both_clip;

    assign both_re   = PAIR_BITS'(adc_q[lane].re) + PAIR_BITS'(loop_q[lane].re);
    assign both_im   = PAIR_BITS'(adc_q[lane].im) + PAIR_BITS'(loop_q[lane].im);
    assign both_clip = valid_q[1]
        && (clips(wide_sample_t'(both_re)) || clips(wide_sample_t'(both_im)));

    always_comb begin
      case (cfg_q[1].input_sel)
        INPUT_LOOPBACK: begin
          sel_x[lane]   = loop_q[lane];
          sel_ovr[lane] = 1'b0;
        end
        INPUT_SUM: begin
          sel_x[lane].re = clamp(wide_sample_t'(both_re));
          sel_x[lane].im = clamp(wide_sample_t'(both_im));
          sel_ovr[lane]  = ovr_q[1][lane] || both_clip;
        end
        default: begin
          sel_x[lane]   = adc_q[lane];
          sel_ovr[lane] = ovr_q[1][lane];
        end
      endcase
    end
  end

  // Carry control down the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q       <= '0;
      first_q       <= '0;
      parity_q      <= '0;
      before_load_q <= '0;
      ovr_event_q   <= 1'b0;
      for (int stage = 1; stage <= STAGE_OUT; stage++) begin
        ovr_q[stage] <= '0;
      end
      for (int stage = 1; stage <= STAGE_ROUND; stage++) begin
        cfg_q[stage] <= '0;
      end
    end else begin
      valid_q             <= {valid_q[STAGE_OUT-1:1], 1'b1};
      first_q             <= {first_q[STAGE_OUT-1:1], tick.cs_first};
      parity_q            <= {parity_q[STAGE_OUT-1:1], tick.parity};
      before_load_q       <= {before_load_q[STAGE_OFFSET-1:2], tick.load};
      ovr_event_q         <= |sel_ovr;
      ovr_q[1]            <= adc_ovr;
      ovr_q[STAGE_SELECT] <= sel_ovr;
      for (int stage = STAGE_SELECT + 1; stage <= STAGE_OUT; stage++) begin
        ovr_q[stage] <= ovr_q[stage-1];
      end
      if (tick.cs_first) begin
        cfg_q[1] <= cfg;
      end
      for (int stage = 2; stage <= STAGE_ROUND; stage++) begin
        cfg_q[stage] <= cfg_q[stage-1];
      end
    end
  end

  assign ovr_event = ovr_event_q;

  // Hold the samples until their estimate is ready
  always_ff @(posedge clk) begin
    wait_q[STAGE_SELECT] <= sel_x;
    for (int stage = STAGE_SELECT + 1; stage <= STAGE_OFFSET; stage++) begin
      wait_q[stage] <= wait_q[stage-1];
    end
  end

  // Sum the selected samples of a channel sample
  always_ff @(posedge clk) begin
    for (int half = 0; half < PAIRS; half++) begin
      pair_re_q[half] <= PAIR_BITS'(wait_q[STAGE_SELECT][2*half].re)
          + PAIR_BITS'(wait_q[STAGE_SELECT][2*half+1].re);
      pair_im_q[half] <= PAIR_BITS'(wait_q[STAGE_SELECT][2*half].im)
          + PAIR_BITS'(wait_q[STAGE_SELECT][2*half+1].im);
    end
    quad_re_q      <= QUAD_BITS'(pair_re_q[0]) + QUAD_BITS'(pair_re_q[1]);
    quad_im_q      <= QUAD_BITS'(pair_im_q[0]) + QUAD_BITS'(pair_im_q[1]);
    quad_prev_re_q <= quad_re_q;
    quad_prev_im_q <= quad_im_q;
    sum8_re_q      <= SUM8_BITS'(quad_re_q) + SUM8_BITS'(quad_prev_re_q);
    sum8_im_q      <= SUM8_BITS'(quad_im_q) + SUM8_BITS'(quad_prev_im_q);
  end

  // Shift the sum and the estimate apart
  // (a - b) >>> k equals (a >>> k) - (b >>> k) - borrow, with borrow set when the low k bits of b
  // exceed those of a. The shift then runs in the cycle before the update instead of inside its
  // add. The sum is complete when the second word reaches stage 5, with the estimate of the same
  // channel sample on est_q in that cycle.
  assign shift     = cfg_q[STAGE_SUM].dc_shift;
  assign low_mask  = ~({EST_BITS{1'b1}} << shift);
  assign target[0]   = EST_BITS'(sum8_re_q) <<< SUM8_SHIFT;
  assign target[1]   = EST_BITS'(sum8_im_q) <<< SUM8_SHIFT;
  assign est_part[0] = est_re_q;
  assign est_part[1] = est_im_q;

  always_ff @(posedge clk) begin
    for (int part = 0; part < PARTS; part++) begin
      target_q[part]    <= target[part] >>> shift;
      est_shift_q[part] <= est_part[part] >>> shift;
      borrow_q[part]    <= (est_part[part] & low_mask) > (target[part] & low_mask);
    end
  end

  // Add the shifted terms to each estimate
  // The shifted estimate is subtracted as its complement plus the inverted borrow. The upper half
  // is formed for both carries on kept nets, so that synthesis keeps the carry chain at 16 bits.
  assign est_now[0] = est_re_q;
  assign est_now[1] = est_im_q;
  assign est_now[2] = est_half_re_q;
  assign est_now[3] = est_half_im_q;

  for (genvar index = 0; index < ESTIMATES; index++) begin : g_add
    localparam int unsigned PART = index % PARTS;
    est_t                 sum_bits;
    est_t                 carry_bits;
    (* keep *)
    logic [EST_SPLIT:0]   lower;
    (* keep *)
    logic [EST_SPLIT-1:0] upper;
    (* keep *)
    logic [EST_SPLIT-1:0] upper_carry;

    assign sum_bits = est_now[index] ^ target_q[PART] ^ ~est_shift_q[PART];
    assign carry_bits = ((est_now[index] & target_q[PART]) | (est_now[index] & ~est_shift_q[PART])
        | (target_q[PART] & ~est_shift_q[PART])) << 1 | est_t'(!borrow_q[PART]);
    assign lower = (EST_SPLIT + 1)'(sum_bits[EST_SPLIT-1:0])
        + (EST_SPLIT + 1)'(carry_bits[EST_SPLIT-1:0]);
    assign upper = sum_bits[EST_BITS-1:EST_SPLIT] + carry_bits[EST_BITS-1:EST_SPLIT];
    assign upper_carry = sum_bits[EST_BITS-1:EST_SPLIT] + carry_bits[EST_BITS-1:EST_SPLIT] + 1'b1;
    assign est_next[index] = {lower[EST_SPLIT] ? upper_carry : upper, lower[EST_SPLIT-1:0]};
  end

  // Update the estimate once per channel sample
  // Skip the update of the channel sample that holds the cycle before a load. That cycle's word
  // is in stage 1 when tick.load is seen, so its mark enters at stage 2. When it is a first word,
  // the load has cut its channel sample to one cycle, which has no update to skip.
  assign est_update = valid_q[STAGE_OFFSET] && !first_q[STAGE_OFFSET]
      && !before_load_q[STAGE_OFFSET];

  // The estimate stays inside the range of its inputs, so the sum is taken
  // modulo 2^32. est_half_q runs 2^15 above it and gives the rounded offset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_re_q      <= '0;
      est_im_q      <= '0;
      est_half_re_q <= EST_HALF;
      est_half_im_q <= EST_HALF;
    end else if (est_update) begin
      if (!cfg_q[STAGE_OFFSET].dc_enable) begin
        est_re_q      <= '0;
        est_im_q      <= '0;
        est_half_re_q <= EST_HALF;
        est_half_im_q <= EST_HALF;
      end else if (!cfg_q[STAGE_OFFSET].dc_freeze) begin
        est_re_q      <= est_next[0];
        est_im_q      <= est_next[1];
        est_half_re_q <= est_next[2];
        est_half_im_q <= est_next[3];
      end
    end
  end

  assign status.dc_re = est_re_q;
  assign status.dc_im = est_im_q;

  // Remove the offset
  assign offset_re = sample_t'(est_half_re_q >>> EST_FRAC);
  assign offset_im = sample_t'(est_half_im_q >>> EST_FRAC);

  // Copy the correction terms beside the multipliers
  // The copies move with x1_q, so they equal cfg_q[STAGE_MULTIPLY] but start the product paths
  // at plain flops instead of the slower reset flops of the configuration chain. Each byte of
  // each lane's sample has its own kept copy, so a term bit feeds only two 8 x 8 products.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int part = 0; part < BYTES; part++) begin
        gain_q[lane][part]  <= cfg_q[STAGE_OFFSET].iq_gain;
        phase_q[lane][part] <= cfg_q[STAGE_OFFSET].iq_phase;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (cfg_q[STAGE_OFFSET].dc_enable) begin
        x1_q[lane].re <= clamp(wide_sample_t'(wait_q[STAGE_OFFSET][lane].re)
            - wide_sample_t'(offset_re));
        x1_q[lane].im <= clamp(wide_sample_t'(wait_q[STAGE_OFFSET][lane].im)
            - wide_sample_t'(offset_im));
      end else begin
        x1_q[lane] <= wait_q[STAGE_OFFSET][lane];
      end
    end
  end

  // Multiply for the I/Q correction, byte by byte
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int part = 0; part < BYTES; part++) begin
        for (int term = 0; term < BYTES; term++) begin
          gain_part_q[lane][part][term] <= PIECE_BITS'(byte_of(x1_q[lane].im, part))
              * PIECE_BITS'(byte_of(gain_q[lane][part], term));
          phase_part_q[lane][part][term] <= PIECE_BITS'(byte_of(x1_q[lane].re, part))
              * PIECE_BITS'(byte_of(phase_q[lane][part], term));
        end
      end
    end
    x1_hold_q[STAGE_MULTIPLY+1] <= x1_q;
    for (int stage = STAGE_MULTIPLY + 2; stage <= STAGE_ROUND; stage++) begin
      x1_hold_q[stage] <= x1_hold_q[stage-1];
    end
  end

  // Add the partial products
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [IQ_SUM_BITS-1:0] total;
      total = '0;
      for (int part = 0; part < BYTES; part++) begin
        for (int term = 0; term < BYTES; term++) begin
          total = total + (IQ_SUM_BITS'(gain_part_q[lane][part][term]) <<< (BYTE_BITS * (part + term)))
              + (IQ_SUM_BITS'(phase_part_q[lane][part][term]) <<< (BYTE_BITS * (part + term)));
        end
      end
      iq_sum_q[lane] <= total;
    end
  end

  // Round and saturate the corrected imaginary part
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      x2_q[lane].re <= x1_hold_q[STAGE_ROUND][lane].re;
      if (cfg_q[STAGE_ROUND].iq_enable) begin
        x2_q[lane].im <= clamp(wide_sample_t'((iq_sum_q[lane] + IQ_HALF) >>> IQ_FRAC));
      end else begin
        x2_q[lane].im <= x1_hold_q[STAGE_ROUND][lane].im;
      end
    end
  end

  assign out.x      = x2_q;
  assign out.ovr    = ovr_q[STAGE_OUT];
  assign out.first  = first_q[STAGE_OUT];
  assign out.parity = parity_q[STAGE_OUT];

`ifndef SYNTHESIS
  logic checks_off;
  assign checks_off = !rst_n;

  // Follow counter loads down the pipeline
  // A PPS load may move the channel-sample phase, which breaks the alternation of first and
  // second words once, so those two checks skip the words around a load. They also skip the
  // load cycle itself, because simulators differ in whether disable iff sees the values before
  // or after the clock edge.
  logic [STAGE_OUT+1:0] jump_seen;
  logic [STAGE_OFFSET:0] load_seen_q;

  tbx_count_jump #(
      .DEPTH      (STAGE_OUT + 1),
      .COUNT_RESET('0)
  ) u_count_jump (
      .clk  (clk),
      .rst_n(rst_n),
      .count(tick.count),
      .seen (jump_seen)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_seen_q <= '0;
    end else begin
      load_seen_q <= {load_seen_q[STAGE_OFFSET-1:0], tick.load};
    end
  end

  // Check the split shift against the plain difference
  localparam int unsigned DIFF_BITS = EST_BITS + 1;
  logic signed [DIFF_BITS-1:0] diff_re_q;
  logic signed [DIFF_BITS-1:0] diff_im_q;
  logic        [SHIFT_BITS-1:0] shift_q;

  always_ff @(posedge clk) begin
    diff_re_q <= (DIFF_BITS'(sum8_re_q) <<< SUM8_SHIFT) - DIFF_BITS'(est_re_q);
    diff_im_q <= (DIFF_BITS'(sum8_im_q) <<< SUM8_SHIFT) - DIFF_BITS'(est_im_q);
    shift_q   <= shift;
  end

  a_step_exact :
  assert property (@(posedge clk) disable iff (checks_off) est_update |->
      target_q[0] - est_shift_q[0] - EST_BITS'(borrow_q[0]) == EST_BITS'(diff_re_q >>> shift_q)
      && target_q[1] - est_shift_q[1] - EST_BITS'(borrow_q[1]) == EST_BITS'(diff_im_q >>> shift_q)
      && shift_q == cfg_q[STAGE_OFFSET].dc_shift)
  else $error("tbx_adcfe: estimate step differs from the shifted difference");

  // Check the byte products against whole products
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check_iq
    a_iq_exact :
    assert property (@(posedge clk) disable iff (checks_off) valid_q[STAGE_ROUND] |->
        iq_sum_q[lane] == IQ_SUM_BITS'(x1_hold_q[STAGE_ROUND][lane].im)
        * IQ_SUM_BITS'($signed(cfg_q[STAGE_ROUND].iq_gain))
        + IQ_SUM_BITS'(x1_hold_q[STAGE_ROUND][lane].re)
        * IQ_SUM_BITS'($signed(cfg_q[STAGE_ROUND].iq_phase)))
    else $error("tbx_adcfe: I/Q sum differs from the whole products in lane %0d", lane);
  end

  // Correct channel sample m0 with the estimate of the channel sample before the load
  // Follow the load through a reset shift register rather than $past, so that a random value
  // from before reset never reaches these checks.
  a_load_skips_update :
  assert property (@(posedge clk) disable iff (checks_off) load_seen_q[STAGE_OFFSET - 1] |->
      $stable({est_re_q, est_im_q, est_half_re_q, est_half_im_q}))
  else $error("tbx_adcfe: estimate updated by the channel sample before a load");

  a_load_keeps_updates :
  assert property (@(posedge clk) disable iff (checks_off) load_seen_q[STAGE_OFFSET] |-> est_update)
  else $error("tbx_adcfe: no estimate update for the first channel sample after a load");

  a_event_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(ovr_event))
  else $error("tbx_adcfe: unknown over-range event");

  a_control_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {out.ovr, out.first, out.parity, status}
  ))
  else $error("tbx_adcfe: unknown control output or estimate");

  a_first_alternates :
  assert property (@(posedge clk) disable iff (checks_off || jump_seen != '0)
      valid_q[STAGE_OUT] && out.first |=> !out.first)
  else $error("tbx_adcfe: first word twice in a row");

  a_second_follows :
  assert property (@(posedge clk) disable iff (checks_off || jump_seen != '0)
      valid_q[STAGE_OUT] && !out.first |=> out.first)
  else $error("tbx_adcfe: second word twice in a row");

  a_words_after_first :
  assert property (@(posedge clk) disable iff (checks_off) $rose(valid_q[1]) |-> first_q[1])
  else $error("tbx_adcfe: first word after reset is not a channel-sample start");
`endif

endmodule
