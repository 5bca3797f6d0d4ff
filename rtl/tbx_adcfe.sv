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
    // Only the channel-sample phase of the time base is used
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
  localparam int unsigned DIFF_BITS = EST_BITS + 1;
  localparam int unsigned SUM8_SHIFT = EST_FRAC - $clog2(DECIMATION);
  localparam int unsigned PROD_BITS = 2 * SAMPLE_BITS;
  localparam int unsigned IQ_FRAC = 14;
  localparam int unsigned IQ_SUM_BITS = PROD_BITS + 1;
  localparam int unsigned WIDE_BITS = 32;
  localparam int unsigned PAIRS = SAMPLES_PER_CYCLE / 2;

  // Stages are counted from the ports. Stages 3 to 6 only hold the samples
  // until the estimate of their channel sample is ready.
  localparam int unsigned STAGE_SELECT = 2;
  localparam int unsigned STAGE_OFFSET = 6;
  localparam int unsigned STAGE_MULTIPLY = 7;
  localparam int unsigned STAGE_ROUND = 9;
  localparam int unsigned STAGE_OUT = 10;

  localparam logic signed [EST_BITS-1:0] EST_HALF = EST_BITS'(1) <<< (EST_FRAC - 1);
  localparam logic signed [IQ_SUM_BITS-1:0] IQ_HALF = IQ_SUM_BITS'(1) <<< (IQ_FRAC - 1);
  typedef logic signed [SAMPLE_BITS-1:0] sample_t;
  typedef logic signed [WIDE_BITS-1:0] wide_t;

  localparam wide_t SAMPLE_MAX = wide_t'((1 << (SAMPLE_BITS - 1)) - 1);
  localparam wide_t SAMPLE_MIN = -wide_t'(1 << (SAMPLE_BITS - 1));

  function automatic logic clips(input wide_t value);
    return (value > SAMPLE_MAX) || (value < SAMPLE_MIN);
  endfunction

  function automatic sample_t clamp(input wide_t value);
    if (value > SAMPLE_MAX) begin
      return sample_t'(SAMPLE_MAX);
    end
    if (value < SAMPLE_MIN) begin
      return sample_t'(SAMPLE_MIN);
    end
    return sample_t'(value);
  endfunction

  // Control travelling with the samples
  logic        [    STAGE_OUT:1] valid_q;
  logic        [    STAGE_OUT:1] first_q;
  logic        [    STAGE_OUT:1] parity_q;
  logic        [      LANES-1:0] ovr_q          [                 1:STAGE_OUT];
  req_t                          cfg_q          [               1:STAGE_ROUND];

  // Samples
  conv_word_t                    adc_q;
  conv_word_t                    loop_q;
  conv_word_t                    sel_x;
  logic        [      LANES-1:0] sel_ovr;
  conv_word_t                    wait_q         [   STAGE_SELECT:STAGE_OFFSET];
  conv_word_t                    x1_q;
  conv_word_t                    x1_hold_q      [STAGE_MULTIPLY+1:STAGE_ROUND];
  logic signed [  PROD_BITS-1:0] gain_prod_q    [                       LANES];
  logic signed [  PROD_BITS-1:0] phase_prod_q   [                       LANES];
  logic signed [IQ_SUM_BITS-1:0] iq_sum_q       [                       LANES];
  conv_word_t                    x2_q;

  // Offset estimate
  logic signed [  PAIR_BITS-1:0] pair_re_q      [                       PAIRS];
  logic signed [  PAIR_BITS-1:0] pair_im_q      [                       PAIRS];
  logic signed [  QUAD_BITS-1:0] quad_re_q;
  logic signed [  QUAD_BITS-1:0] quad_im_q;
  logic signed [  QUAD_BITS-1:0] quad_prev_re_q;
  logic signed [  QUAD_BITS-1:0] quad_prev_im_q;
  logic signed [  SUM8_BITS-1:0] sum8_re_q;
  logic signed [  SUM8_BITS-1:0] sum8_im_q;
  logic signed [  DIFF_BITS-1:0] diff_re_q;
  logic signed [  DIFF_BITS-1:0] diff_im_q;
  logic signed [   EST_BITS-1:0] step_re;
  logic signed [   EST_BITS-1:0] step_im;
  logic signed [   EST_BITS-1:0] est_re_q;
  logic signed [   EST_BITS-1:0] est_im_q;
  logic signed [   EST_BITS-1:0] est_half_re_q;
  logic signed [   EST_BITS-1:0] est_half_im_q;
  logic                          est_update;
  sample_t                       offset_re;
  sample_t                       offset_im;
  logic                          ovr_event_q;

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
    assign both_clip = valid_q[1] && (clips(wide_t'(both_re)) || clips(wide_t'(both_im)));

    always_comb begin
      case (cfg_q[1].input_sel)
        INPUT_LOOPBACK: begin
          sel_x[lane]   = loop_q[lane];
          sel_ovr[lane] = 1'b0;
        end
        INPUT_SUM: begin
          sel_x[lane].re = clamp(wide_t'(both_re));
          sel_x[lane].im = clamp(wide_t'(both_im));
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
      valid_q     <= '0;
      first_q     <= '0;
      parity_q    <= '0;
      ovr_event_q <= 1'b0;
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

  // Compare the sum with the estimate
  // The sum is complete when the second word reaches stage 5 and the
  // estimate of the same channel sample is on est_q in that cycle.
  always_ff @(posedge clk) begin
    diff_re_q <= (DIFF_BITS'(sum8_re_q) <<< SUM8_SHIFT) - DIFF_BITS'(est_re_q);
    diff_im_q <= (DIFF_BITS'(sum8_im_q) <<< SUM8_SHIFT) - DIFF_BITS'(est_im_q);
  end

  // Update the estimate once per channel sample
  assign est_update = valid_q[STAGE_OFFSET] && !first_q[STAGE_OFFSET];
  assign step_re    = EST_BITS'(diff_re_q >>> cfg_q[STAGE_OFFSET].dc_shift);
  assign step_im    = EST_BITS'(diff_im_q >>> cfg_q[STAGE_OFFSET].dc_shift);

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
        est_re_q      <= est_re_q + step_re;
        est_im_q      <= est_im_q + step_im;
        est_half_re_q <= est_half_re_q + step_re;
        est_half_im_q <= est_half_im_q + step_im;
      end
    end
  end

  assign status.dc_re = est_re_q;
  assign status.dc_im = est_im_q;

  // Remove the offset
  assign offset_re = sample_t'(est_half_re_q >>> EST_FRAC);
  assign offset_im = sample_t'(est_half_im_q >>> EST_FRAC);

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (cfg_q[STAGE_OFFSET].dc_enable) begin
        x1_q[lane].re <= clamp(wide_t'(wait_q[STAGE_OFFSET][lane].re) - wide_t'(offset_re));
        x1_q[lane].im <= clamp(wide_t'(wait_q[STAGE_OFFSET][lane].im) - wide_t'(offset_im));
      end else begin
        x1_q[lane] <= wait_q[STAGE_OFFSET][lane];
      end
    end
  end

  // Multiply for the I/Q correction
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      gain_prod_q[lane]  <= PROD_BITS'(x1_q[lane].im) * PROD_BITS'(cfg_q[STAGE_MULTIPLY].iq_gain);
      phase_prod_q[lane] <= PROD_BITS'(x1_q[lane].re) * PROD_BITS'(cfg_q[STAGE_MULTIPLY].iq_phase);
    end
    x1_hold_q[STAGE_MULTIPLY+1] <= x1_q;
    for (int stage = STAGE_MULTIPLY + 2; stage <= STAGE_ROUND; stage++) begin
      x1_hold_q[stage] <= x1_hold_q[stage-1];
    end
  end

  // Add the products
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      iq_sum_q[lane] <= IQ_SUM_BITS'(gain_prod_q[lane]) + IQ_SUM_BITS'(phase_prod_q[lane]);
    end
  end

  // Round and saturate the corrected imaginary part
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      x2_q[lane].re <= x1_hold_q[STAGE_ROUND][lane].re;
      if (cfg_q[STAGE_ROUND].iq_enable) begin
        x2_q[lane].im <= clamp(wide_t'((iq_sum_q[lane] + IQ_HALF) >>> IQ_FRAC));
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

  a_event_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(ovr_event))
  else $error("tbx_adcfe: unknown over-range event");

  a_control_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {out.ovr, out.first, out.parity, status}
  ))
  else $error("tbx_adcfe: unknown control output or estimate");

  a_first_alternates :
  assert property (@(posedge clk) disable iff (checks_off)
      valid_q[STAGE_OUT] && out.first |=> !out.first)
  else $error("tbx_adcfe: first word twice in a row");

  a_second_follows :
  assert property (@(posedge clk) disable iff (checks_off)
      valid_q[STAGE_OUT] && !out.first |=> out.first)
  else $error("tbx_adcfe: second word twice in a row");

  a_words_after_first :
  assert property (@(posedge clk) disable iff (checks_off) $rose(valid_q[1]) |-> first_q[1])
  else $error("tbx_adcfe: first word after reset is not a channel-sample start");
`endif

endmodule
