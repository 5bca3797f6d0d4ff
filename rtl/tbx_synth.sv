// Synthesis filter bank

module tbx_synth
  import tbx_pkg::cfg_t;
  import tbx_pkg::CFG_PRODUCT;
  import tbx_pkg::CHANNELS;
  import tbx_pkg::DECIMATION;
  import tbx_pkg::SAMPLE_BITS;
  import tbx_pkg::SAMPLES_PER_CYCLE;
  import tbx_pkg::SETTLE_SAMPLES;
  import tbx_pkg::PRESAT_BITS;
  import tbx_pkg::wide_sample_t;
  import tbx_pkg::clamp;
  import tbx_pkg::tick_t;
  import tbx_pkg::conv_word_t;
  import tbx_pkg::csum_out_t;
  import tbx_pkg::synth_out_t;
  import tbx_pkg::crest_tap_t;
  import tbx_proto_pkg::PROTO;
  import tbx_proto_pkg::PROTO_TAPS;
#(
    parameter cfg_t CFG   = CFG_PRODUCT,
    parameter type  req_t = csum_out_t,
    parameter type  rsp_t = synth_out_t
) (
    input  logic       clk,
    input  logic       rst_n,
    input  tick_t      tick,
    input  req_t       in,
    output rsp_t       out,
    output crest_tap_t tap
);

  localparam int unsigned TAPS = PROTO_TAPS / DECIMATION;
  localparam int unsigned LANES = SAMPLES_PER_CYCLE;

  // Widen by one bit so that negating -32768 cannot overflow
  localparam int unsigned FFT_IN_BITS = SAMPLE_BITS + 1;
  localparam int unsigned FFT_OUT_BITS = FFT_IN_BITS + 5;
  localparam int unsigned V_FRAC = 2;
  localparam int unsigned Y_FRAC = 14;

  localparam logic signed [FFT_OUT_BITS-1:0] V_HALF = FFT_OUT_BITS'(1 << (V_FRAC - 1));
  localparam logic signed [FFT_OUT_BITS-1:0] V_MAX = FFT_OUT_BITS'((1 << (SAMPLE_BITS - 1)) - 1);
  localparam logic signed [FFT_OUT_BITS-1:0] V_MIN = -FFT_OUT_BITS'(1 << (SAMPLE_BITS - 1));

  // Find the largest sum of |g| over the taps of one output phase
  function automatic longint unsigned phase_gain();
    longint unsigned gain = 0;
    for (int r = 0; r < DECIMATION; r++) begin
      longint unsigned total = 0;
      for (int i = 0; i < TAPS; i++) begin
        longint signed coeff = longint'(PROTO[r+DECIMATION*i]);
        total += longint'(coeff < 0 ? -coeff : coeff);
      end
      gain = (total > gain) ? total : gain;
    end
    return gain;
  endfunction

  // Size products and sums for that gain at full-scale v
  localparam int unsigned ACC_BITS = $clog2((phase_gain() << (SAMPLE_BITS - 1)) + 1) + 1;
  localparam int unsigned ROUNDED_BITS = ACC_BITS - Y_FRAC;

  localparam int unsigned LOW_BITS = Y_FRAC + 2;
  localparam int unsigned ROUND_CARRY_BITS = 2;
  localparam logic [LOW_BITS-1:0] Y_HALF = LOW_BITS'(1 << (Y_FRAC - 1));
  localparam int unsigned TAP_SPLIT = 8;
  localparam logic signed [ROUNDED_BITS-1:0] Y_MAX = ROUNDED_BITS'((1 << (SAMPLE_BITS - 1)) - 1);
  localparam logic signed [ROUNDED_BITS-1:0] Y_MIN = -ROUNDED_BITS'(1 << (SAMPLE_BITS - 1));

  typedef logic signed [ROUNDED_BITS-1:0] high_t;
  typedef logic [LOW_BITS-1:0] low_t;

  // A sum kept as high * 2^Y_FRAC + low, as the adder tree leaves it
  typedef struct packed {
    high_t high;
    low_t  low;
  } part_t;

  // Rounding carries 0, 1 or 2 into the high half. The three high sums are formed
  // beside the low add and the carry picks one, so that the two adds do not chain.
  function automatic high_t round_part(input part_t total);
    logic  [ROUND_CARRY_BITS-1:0] carry;
    high_t                        high_plus_0;
    high_t                        high_plus_1;
    high_t                        high_plus_2;
    carry       = ROUND_CARRY_BITS'((total.low + Y_HALF) >> Y_FRAC);
    high_plus_0 = total.high;
    high_plus_1 = total.high + high_t'(1);
    high_plus_2 = total.high + high_t'(2);
    case (carry)
      2'd0: return high_plus_0;
      2'd1: return high_plus_1;
      default: return high_plus_2;
    endcase
  endfunction

  // Delay from v of an index to the clip decision of that index
  localparam int unsigned V_CLIP_DELAY = 8;

  logic signed [FFT_IN_BITS-1:0] rotated_re[CHANNELS];
  logic signed [FFT_IN_BITS-1:0] rotated_im[CHANNELS];
  logic fft_in_valid;
  logic fft_out_valid;
  logic tap_first;
  logic signed [FFT_OUT_BITS-1:0] f_re[CHANNELS];
  logic signed [FFT_OUT_BITS-1:0] f_im[CHANNELS];

  logic signed [FFT_OUT_BITS-1:0] f_rounded_re[CHANNELS];
  logic signed [FFT_OUT_BITS-1:0] f_rounded_im[CHANNELS];
  logic signed [SAMPLE_BITS-1:0] v_re[CHANNELS];
  logic signed [SAMPLE_BITS-1:0] v_im[CHANNELS];
  logic [CHANNELS-1:0] point_clip;
  logic signed [SAMPLE_BITS-1:0] history_re[TAPS][CHANNELS];
  logic signed [SAMPLE_BITS-1:0] history_im[TAPS][CHANNELS];
  logic v_clip;

  part_t total_re[LANES];
  part_t total_im[LANES];
  logic signed [ROUNDED_BITS-1:0] rounded_re[LANES];
  logic signed [ROUNDED_BITS-1:0] rounded_im[LANES];
  logic [LANES-1:0] sample_clip;

  conv_word_t dac;
  conv_word_t dac_port;
  conv_word_t loopback_early;
  conv_word_t loopback;
  logic [V_CLIP_DELAY-1:0] v_clip_delay;
  logic y_clip;
  logic y_clip_early;
  logic index_clip;
  logic clip;
  logic clip_event;
  logic tick_unused;
  logic in_unused;

  assign tick_unused = ^{tick.count, tick.load};
  assign in_unused   = in.clip ^ in.clip_event;

  // Negate odd channels of odd indices. M is nine channel samples behind the present one,
  // so its parity is the opposite of tick.parity.
  for (genvar c = 0; c < CHANNELS; c++) begin : g_rotate
    always_ff @(posedge clk) begin
      if ((c % 2 == 1) && !tick.parity) begin
        rotated_re[c] <= -FFT_IN_BITS'(in.chan[c].re);
        rotated_im[c] <= -FFT_IN_BITS'(in.chan[c].im);
      end else begin
        rotated_re[c] <= FFT_IN_BITS'(in.chan[c].re);
        rotated_im[c] <= FFT_IN_BITS'(in.chan[c].im);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_in_valid <= 1'b0;
    end else begin
      fft_in_valid <= tick.cs_first;
    end
  end

  // Keep a copy of the channel-sample phase for the tap selects
  // The copy follows the time base one cycle late, so it is wrong in a load cycle that moves the
  // phase. The products of that cycle reach the DAC port only while it is held at zero.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_first <= 1'b1;
    end else begin
      tap_first <= !tick.cs_first;
    end
  end

  tbx_fft16 #(
      .CFG       (CFG),
      .IN_BITS   (FFT_IN_BITS),
      .OUT_BITS  (FFT_OUT_BITS),
      .TICK_DELAY(1)
  ) u_fft16 (
      .clk      (clk),
      .rst_n    (rst_n),
      .tick     (tick),
      .in_valid (fft_in_valid),
      .in_re    (rotated_re),
      .in_im    (rotated_im),
      .out_valid(fft_out_valid),
      .out_re   (f_re),
      .out_im   (f_im)
  );

  // Round and saturate v
  for (genvar p = 0; p < CHANNELS; p++) begin : g_point
    assign f_rounded_re[p] = (f_re[p] + V_HALF) >>> V_FRAC;
    assign f_rounded_im[p] = (f_im[p] + V_HALF) >>> V_FRAC;
    assign v_re[p] = SAMPLE_BITS'(
        (f_rounded_re[p] > V_MAX) ? V_MAX : (f_rounded_re[p] < V_MIN) ? V_MIN : f_rounded_re[p]);
    assign v_im[p] = SAMPLE_BITS'(
        (f_rounded_im[p] > V_MAX) ? V_MAX : (f_rounded_im[p] < V_MIN) ? V_MIN : f_rounded_im[p]);
    assign point_clip[p] = (f_rounded_re[p] > V_MAX) || (f_rounded_re[p] < V_MIN) ||
        (f_rounded_im[p] > V_MAX) || (f_rounded_im[p] < V_MIN);
  end

  // Shift v into the history once per channel sample
  always_ff @(posedge clk) begin
    if (fft_out_valid) begin
      history_re[0] <= v_re;
      history_im[0] <= v_im;
      for (int i = 1; i < TAPS; i++) begin
        history_re[i] <= history_re[i-1];
        history_im[i] <= history_im[i-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_clip <= 1'b0;
    end else if (fft_out_valid) begin
      v_clip <= |point_clip;
    end
  end

  // Multiply by the prototype: phases 0 to 3 in the second cycle, 4 to 7 in the first
  for (genvar q = 0; q < LANES; q++) begin : g_lane
    logic signed [SAMPLE_BITS-1:0] coeff  [TAPS];
    logic signed [SAMPLE_BITS-1:0] tap_re [TAPS];
    logic signed [SAMPLE_BITS-1:0] tap_im [TAPS];
    part_t                         sum_re;
    part_t                         sum_im;

    for (genvar i = 0; i < TAPS; i++) begin : g_tap
      localparam int unsigned POINT = (q + DECIMATION * i) % CHANNELS;
      localparam logic signed [SAMPLE_BITS-1:0] COEFF_EARLY = PROTO[q+DECIMATION*i];
      localparam logic signed [SAMPLE_BITS-1:0] COEFF_LATE = PROTO[q+LANES+DECIMATION*i];

      assign coeff[i]  = tap_first ? COEFF_LATE : COEFF_EARLY;
      assign tap_re[i] = tap_first ? history_re[i][POINT+LANES] : history_re[i][POINT];
      assign tap_im[i] = tap_first ? history_im[i][POINT+LANES] : history_im[i][POINT];
    end

    // Add the sixteen taps in pairs
    tbx_split_tree #(
        .PRODUCTS (TAPS),
        .DATA_BITS(SAMPLE_BITS),
        .COEF_BITS(SAMPLE_BITS),
        .SPLIT    (TAP_SPLIT),
        .FRAC     (Y_FRAC),
        .HIGH_BITS(ROUNDED_BITS)
    ) u_tree_re (
        .clk     (clk),
        .data    (tap_re),
        .coef    (coeff),
        .sum_high(sum_re.high),
        .sum_low (sum_re.low)
    );

    tbx_split_tree #(
        .PRODUCTS (TAPS),
        .DATA_BITS(SAMPLE_BITS),
        .COEF_BITS(SAMPLE_BITS),
        .SPLIT    (TAP_SPLIT),
        .FRAC     (Y_FRAC),
        .HIGH_BITS(ROUNDED_BITS)
    ) u_tree_im (
        .clk     (clk),
        .data    (tap_im),
        .coef    (coeff),
        .sum_high(sum_im.high),
        .sum_low (sum_im.low)
    );

    always_ff @(posedge clk) begin
      total_re[q] <= sum_re;
      total_im[q] <= sum_im;
    end

    // Round off the coefficient fraction
    always_ff @(posedge clk) begin
      rounded_re[q] <= round_part(total_re[q]);
      rounded_im[q] <= round_part(total_im[q]);
    end

    assign sample_clip[q] = (rounded_re[q] > Y_MAX) || (rounded_re[q] < Y_MIN) ||
        (rounded_im[q] > Y_MAX) || (rounded_im[q] < Y_MIN);

    // Saturate into the DAC word
    always_ff @(posedge clk) begin
      dac[q].re <= SAMPLE_BITS'(
          (rounded_re[q] > Y_MAX) ? Y_MAX : (rounded_re[q] < Y_MIN) ? Y_MIN : rounded_re[q]);
      dac[q].im <= SAMPLE_BITS'(
          (rounded_im[q] > Y_MAX) ? Y_MAX : (rounded_im[q] < Y_MIN) ? Y_MIN : rounded_im[q]);
    end
  end

  // Tap the rounded samples for the crest meter
  // The tap leads the DAC port by one cycle: tap.y[q] in a cycle is the unsaturated sample that
  // lane q of the DAC port carries in the next cycle. It is not gated while the time base settles.
  for (genvar q = 0; q < LANES; q++) begin : g_tap
    assign tap.y[q].re = PRESAT_BITS'(rounded_re[q]);
    assign tap.y[q].im = PRESAT_BITS'(rounded_im[q]);
  end

  // Drive zero while the time base settles
  // The gate follows the last register, because the port must read zero in the load cycle
  // itself, and the time base shows the load no earlier than that cycle.
  assign dac_port = tick.settled ? dac : '0;

  // Delay the DAC word to the loopback tap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loopback_early <= '0;
      loopback <= '0;
    end else begin
      loopback_early <= dac_port;
      loopback <= loopback_early;
    end
  end

  // Gather v and y saturation of one index
  assign index_clip = v_clip_delay[V_CLIP_DELAY-1] || y_clip_early || y_clip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_clip_delay <= '0;
      y_clip <= 1'b0;
      y_clip_early <= 1'b0;
      clip <= 1'b0;
      clip_event <= 1'b0;
    end else begin
      v_clip_delay <= {v_clip_delay[V_CLIP_DELAY-2:0], v_clip};
      y_clip <= |sample_clip;
      if (tick.cs_first) begin
        y_clip_early <= y_clip;
      end else begin
        clip <= tick.settled && index_clip;
      end
      clip_event <= tick.settled && !tick.cs_first && index_clip;
    end
  end

  always_comb begin
    out.dac = dac_port;
    out.loopback = loopback;
    out.clip = clip;
    out.clip_event = clip_event;
  end

`ifndef SYNTHESIS
  logic checks_off;
  assign checks_off = !rst_n;

  // Follow counter loads down the transform
  // fft_out_valid follows tick.cs_first by VALID_DELAY cycles, so after a load that moves the
  // channel-sample phase it keeps the old phase for VALID_DELAY cycles. Bit k of load_q turns off
  // the check of the cycle k cycles after the load, because disable iff sees the values that
  // follow the clock edge. The load cycle itself is skipped too, because simulators differ in
  // whether disable iff sees the values before or after the edge.
  localparam int unsigned VALID_DELAY = 8;
  localparam int unsigned SETTLE_CYCLES = 2 * SETTLE_SAMPLES;
  localparam int unsigned QUIET_BITS = $clog2(SETTLE_CYCLES + 1);

  logic [VALID_DELAY-1:0] load_q;
  logic [ QUIET_BITS-1:0] quiet_left;
  logic                   quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q <= '0;
    end else begin
      load_q <= {load_q[VALID_DELAY-2:0], tick.load};
    end
  end

  // Count the quiet cycles after reset and after each load apart from the time base
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_left <= QUIET_BITS'(SETTLE_CYCLES);
    end else if (tick.load) begin
      quiet_left <= QUIET_BITS'(SETTLE_CYCLES - 1);
    end else if (quiet_left != '0) begin
      quiet_left <= quiet_left - 1'b1;
    end
  end

  assign quiet = tick.load || quiet_left != '0;

  a_history_phase :
  assert property (@(posedge clk) disable iff (checks_off || tick.load || load_q != '0)
      fft_out_valid |-> tick.cs_first)
  else $error("tbx_synth: transform output off the channel-sample phase");

  a_tap_phase :
  assert property (@(posedge clk) disable iff (checks_off || tick.load || load_q[0])
      tap_first == tick.cs_first)
  else $error("tbx_synth: the tap phase differs from the time base");

  a_settled_after_load :
  assert property (@(posedge clk) disable iff (checks_off) tick.settled == !quiet)
  else
    $error("tbx_synth: the time base settles at other times than 64 channel samples from a load");

  a_dac_zero_quiet :
  assert property (@(posedge clk) disable iff (checks_off) quiet |-> out.dac == '0)
  else $error("tbx_synth: DAC word while the time base settles");

  a_no_event_quiet :
  assert property (@(posedge clk) disable iff (checks_off) quiet |=> !out.clip_event)
  else $error("tbx_synth: clip event counted while the time base settles");

  a_input_steady :
  assert property (@(posedge clk) disable iff (checks_off) !tick.cs_first |-> $stable(in.chan))
  else $error("tbx_synth: input changed inside a channel sample");

  a_dac_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(out))
  else $error("tbx_synth: unknown output");

  a_event_in_clip :
  assert property (@(posedge clk) disable iff (checks_off) out.clip_event |-> out.clip)
  else $error("tbx_synth: clip event without clip");

  a_event_once :
  assert property (@(posedge clk) disable iff (checks_off) out.clip_event |=> !out.clip_event)
  else $error("tbx_synth: clip event twice for one index");

  a_clip_steady :
  assert property (@(posedge clk) disable iff (checks_off) !tick.cs_first |-> $stable(out.clip))
  else $error("tbx_synth: clip changed inside a channel sample");

  if (ROUNDED_BITS > PRESAT_BITS) begin : g_tap_check
    $error("tbx_synth: the rounded samples are wider than the crest tap");
  end

  conv_word_t tap_saturated;

  for (genvar q = 0; q < LANES; q++) begin : g_tap_saturated
    assign tap_saturated[q].re = clamp(wide_sample_t'(tap.y[q].re));
    assign tap_saturated[q].im = clamp(wide_sample_t'(tap.y[q].im));
  end

  a_tap_to_dac :
  assert property (@(posedge clk) disable iff (checks_off || quiet) out.dac == $past(tap_saturated))
  else $error("tbx_synth: the DAC word is not the saturated tap of the cycle before");

  a_loopback_delay :
  assert property (@(posedge clk) disable iff (checks_off) !$past(
      checks_off, 2
  ) |-> (out.loopback == $past(
      out.dac, 2
  )))
  else $error("tbx_synth: loopback is not the DAC word two cycles late");
`endif

endmodule
