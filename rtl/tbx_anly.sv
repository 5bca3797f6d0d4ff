// Analysis filter bank

module tbx_anly
  import tbx_pkg::*;
  import tbx_proto_pkg::*;
#(
    parameter cfg_t CFG   = CFG_PRODUCT,
    parameter type  req_t = fe_out_t,
    parameter type  rsp_t = anly_out_t
) (
    input  logic  clk,
    input  logic  rst_n,
    // The time base only checks the output timing
    /* verilator lint_off UNUSEDSIGNAL */
    input  tick_t tick,
    /* verilator lint_on UNUSEDSIGNAL */
    input  req_t  in,
    output rsp_t  out
);

  localparam int unsigned TAPS = CFG.taps;
  localparam int unsigned BRANCHES = CHANNELS;
  localparam int unsigned SLOTS = BRANCHES / 2;
  localparam int unsigned EARLY_TAPS = TAPS - 1;
  localparam int unsigned LANES = SAMPLES_PER_CYCLE;
  localparam int unsigned PROD_BITS = SAMPLE_BITS + PROTO_BITS;
  localparam int unsigned SUM_BITS = PROD_BITS + 1;
  localparam int unsigned BRANCH_FRAC = 15;
  localparam int unsigned BRANCH_BITS = SUM_BITS - BRANCH_FRAC;
  localparam int unsigned FFT_GROWTH = 5;
  localparam int unsigned FFT_OUT_BITS = BRANCH_BITS + FFT_GROWTH;
  localparam int unsigned ROUND_BITS = FFT_OUT_BITS + 1;
  localparam int unsigned OUT_FRAC = 2;
  localparam int unsigned FFT_LATENCY = 7;
  localparam int unsigned WINDOW_GROUPS = PROTO_TAPS / DECIMATION;
  localparam int unsigned STRETCH_BITS = $clog2(WINDOW_GROUPS);
  localparam int unsigned SEEN_BITS = $clog2(WINDOW_GROUPS + 2);
  localparam int unsigned TREE_DEPTH = 3;
  // Cycles by which in.first follows the time base, through the front end
  localparam int unsigned FRONT_END_CYCLES = 10;

  localparam int unsigned LOW_BITS = BRANCH_FRAC + 2;
  localparam int unsigned FINISH_CARRY_BITS = 2;
  localparam int unsigned SAMPLE_SPLIT = 8;
  localparam logic signed [ROUND_BITS-1:0] OUT_HALF = ROUND_BITS'(1) <<< (OUT_FRAC - 1);
  localparam logic [STRETCH_BITS-1:0] STRETCH = STRETCH_BITS'(WINDOW_GROUPS - 1);
  localparam logic [SEEN_BITS-1:0] SEEN_WARM = SEEN_BITS'(WINDOW_GROUPS + 1);

  // Branches whose newest tap is multiplied in the first or the second word
  // of a channel sample. Branch 0 must be in the first word and branches 1
  // to 4 in the second, because their samples arrive there.
  localparam int unsigned LATE_FIRST[SLOTS] = '{0, 5, 6, 7, 8, 9, 10, 11};
  localparam int unsigned LATE_SECOND[SLOTS] = '{1, 2, 3, 4, 12, 13, 14, 15};

  typedef logic signed [PROTO_BITS-1:0] coef_t;
  typedef logic signed [PROD_BITS-1:0] prod_t;
  typedef logic signed [BRANCH_BITS-1:0] branch_t;
  typedef logic [BRANCH_FRAC-1:0] frac_t;
  typedef logic [LOW_BITS-1:0] low_t;

  // A sum kept as high * 2^BRANCH_FRAC + low, as the adder tree leaves it
  typedef struct packed {
    branch_t high;
    low_t    low;
  } part_t;

  typedef logic signed [FFT_OUT_BITS-1:0] bin_t;

  // Sample positions count from lane 0 of the word now on the input. The
  // older taps of output M are multiplied two channel samples early, those of
  // branches 0 to 7 in the first word of M - 2 and the rest in its second word.
  function automatic int early_offset(int slot, int tap, bit second);
    if (second) begin
      return int'(BRANCHES - LANES - SLOTS) - slot - int'(BRANCHES) * tap;
    end
    return int'(BRANCHES) - slot - int'(BRANCHES) * tap;
  endfunction

  function automatic int early_coef(int slot, int tap, bit second);
    return slot + (second ? int'(SLOTS) : 0) + int'(BRANCHES) * tap;
  endfunction

  function automatic int late_offset(int branch, bit second);
    return (second ? int'(LANES) : 0) - branch;
  endfunction

  function automatic int word_of(int offset);
    return (int'(LANES) - 1 - offset) / int'(LANES);
  endfunction

  function automatic int lane_of(int offset);
    return offset + int'(LANES) * word_of(offset);
  endfunction

  // The low halves carry 0, 1 or 2 into the high half. The three high sums are formed
  // beside the low add and the carry picks one, so that the two adds do not chain.
  function automatic branch_t finish(input part_t older, input prod_t late);
    logic    [FINISH_CARRY_BITS-1:0] carry;
    branch_t                         high_plus_0;
    branch_t                         high_plus_1;
    branch_t                         high_plus_2;
    carry       = FINISH_CARRY_BITS'((older.low + low_t'(frac_t'(late))) >> BRANCH_FRAC);
    high_plus_0 = older.high + branch_t'(late >>> BRANCH_FRAC);
    high_plus_1 = older.high + branch_t'(late >>> BRANCH_FRAC) + branch_t'(1);
    high_plus_2 = older.high + branch_t'(late >>> BRANCH_FRAC) + branch_t'(2);
    case (carry)
      2'd0: return high_plus_0;
      2'd1: return high_plus_1;
      default: return high_plus_2;
    endcase
  endfunction

  localparam int unsigned HIST_WORDS = word_of(early_offset(SLOTS - 1, TAPS - 1, 1'b1));

  conv_word_t                    hist_q          [ 1:HIST_WORDS];
  conv_word_t                    window          [ HIST_WORDS+1];
  part_t                         tree_re         [        SLOTS];
  part_t                         tree_im         [        SLOTS];
  logic       [  TREE_DEPTH-1:0] tree_first_q;
  part_t                         older_re_q      [     BRANCHES];
  part_t                         older_im_q      [     BRANCHES];
  prod_t                         late_first_re_q [        SLOTS];
  prod_t                         late_first_im_q [        SLOTS];
  prod_t                         late_second_re_q[        SLOTS];
  prod_t                         late_second_im_q[        SLOTS];
  prod_t                         late_re         [     BRANCHES];
  prod_t                         late_im         [     BRANCHES];
  branch_t                       branch_re_q     [     BRANCHES];
  branch_t                       branch_im_q     [     BRANCHES];
  logic                          fft_in_valid_q;
  logic                          fft_out_valid;
  bin_t                          bin_re          [     BRANCHES];
  bin_t                          bin_im          [     BRANCHES];
  chan_word_t                    chan_q;

  logic       [       LANES-1:0] ovr_hist_q      [          1:2];
  logic                          group_ovr;
  logic       [STRETCH_BITS-1:0] stretch_q;
  logic                          flag_q;
  logic       [   SEEN_BITS-1:0] seen_q;
  logic                          warm;
  logic                          side_flag_q     [FFT_LATENCY+1];
  logic                          side_odd_q      [FFT_LATENCY+1];
  logic                          ovr_q;

  // Keep the last words of converter samples
  always_ff @(posedge clk) begin
    hist_q[1] <= in.x;
    for (int word = 2; word <= HIST_WORDS; word++) begin
      hist_q[word] <= hist_q[word-1];
    end
  end

  always_comb begin
    window[0] = in.x;
    for (int word = 1; word <= HIST_WORDS; word++) begin
      window[word] = hist_q[word];
    end
  end

  // Multiply the older taps and add them with the rounding constant
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic signed [SAMPLE_BITS-1:0] sample_re[EARLY_TAPS];
    logic signed [SAMPLE_BITS-1:0] sample_im[EARLY_TAPS];
    coef_t                         coef     [EARLY_TAPS];

    for (genvar tap = 1; tap < TAPS; tap++) begin : g_tap
      localparam int OFFSET_FIRST = early_offset(slot, tap, 1'b0);
      localparam int OFFSET_SECOND = early_offset(slot, tap, 1'b1);
      localparam int WORD_FIRST = word_of(OFFSET_FIRST);
      localparam int LANE_FIRST = lane_of(OFFSET_FIRST);
      localparam int WORD_SECOND = word_of(OFFSET_SECOND);
      localparam int LANE_SECOND = lane_of(OFFSET_SECOND);
      localparam coef_t COEF_FIRST = PROTO[early_coef(slot, tap, 1'b0)];
      localparam coef_t COEF_SECOND = PROTO[early_coef(slot, tap, 1'b1)];

      cplx_t sample;

      assign sample = in.first ? window[WORD_FIRST][LANE_FIRST] : window[WORD_SECOND][LANE_SECOND];
      assign sample_re[tap-1] = sample.re;
      assign sample_im[tap-1] = sample.im;
      assign coef[tap-1] = in.first ? COEF_FIRST : COEF_SECOND;
    end

    tbx_split_tree #(
        .PRODUCTS (EARLY_TAPS),
        .ADD_HALF (1'b1),
        .DATA_BITS(SAMPLE_BITS),
        .COEF_BITS(PROTO_BITS),
        .SPLIT    (SAMPLE_SPLIT),
        .FRAC     (BRANCH_FRAC),
        .HIGH_BITS(BRANCH_BITS)
    ) u_tree_re (
        .clk     (clk),
        .data    (sample_re),
        .coef    (coef),
        .sum_high(tree_re[slot].high),
        .sum_low (tree_re[slot].low)
    );

    tbx_split_tree #(
        .PRODUCTS (EARLY_TAPS),
        .ADD_HALF (1'b1),
        .DATA_BITS(SAMPLE_BITS),
        .COEF_BITS(PROTO_BITS),
        .SPLIT    (SAMPLE_SPLIT),
        .FRAC     (BRANCH_FRAC),
        .HIGH_BITS(BRANCH_BITS)
    ) u_tree_im (
        .clk     (clk),
        .data    (sample_im),
        .coef    (coef),
        .sum_high(tree_im[slot].high),
        .sum_low (tree_im[slot].low)
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_first_q <= '0;
    end else begin
      tree_first_q <= {tree_first_q[TREE_DEPTH-2:0], in.first};
    end
  end

  // Finish each half of the branches and hold it for the final add
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (tree_first_q[TREE_DEPTH-1]) begin
        older_re_q[slot] <= tree_re[slot];
        older_im_q[slot] <= tree_im[slot];
      end else begin
        older_re_q[SLOTS+slot] <= tree_re[slot];
        older_im_q[SLOTS+slot] <= tree_im[slot];
      end
    end
  end

  // Multiply the newest tap of each branch
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_late
    localparam int OFFSET_FIRST = late_offset(LATE_FIRST[slot], 1'b0);
    localparam int OFFSET_SECOND = late_offset(LATE_SECOND[slot], 1'b1);
    localparam int WORD_FIRST = word_of(OFFSET_FIRST);
    localparam int LANE_FIRST = lane_of(OFFSET_FIRST);
    localparam int WORD_SECOND = word_of(OFFSET_SECOND);
    localparam int LANE_SECOND = lane_of(OFFSET_SECOND);
    localparam coef_t COEF_FIRST = PROTO[LATE_FIRST[slot]];
    localparam coef_t COEF_SECOND = PROTO[LATE_SECOND[slot]];

    cplx_t sample;
    coef_t coef;
    prod_t prod_re;
    prod_t prod_im;

    assign sample = in.first ? window[WORD_FIRST][LANE_FIRST] : window[WORD_SECOND][LANE_SECOND];
    assign coef = in.first ? COEF_FIRST : COEF_SECOND;
    assign prod_re = PROD_BITS'(sample.re) * PROD_BITS'(coef);
    assign prod_im = PROD_BITS'(sample.im) * PROD_BITS'(coef);

    always_ff @(posedge clk) begin
      if (in.first) begin
        late_first_re_q[slot] <= prod_re;
        late_first_im_q[slot] <= prod_im;
      end else begin
        late_second_re_q[slot] <= prod_re;
        late_second_im_q[slot] <= prod_im;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      late_re[LATE_FIRST[slot]]  = late_first_re_q[slot];
      late_im[LATE_FIRST[slot]]  = late_first_im_q[slot];
      late_re[LATE_SECOND[slot]] = late_second_re_q[slot];
      late_im[LATE_SECOND[slot]] = late_second_im_q[slot];
    end
  end

  // Add the newest tap in the second word of the channel sample
  always_ff @(posedge clk) begin
    if (!in.first) begin
      for (int branch = 0; branch < BRANCHES; branch++) begin
        branch_re_q[branch] <= finish(older_re_q[branch], late_re[branch]);
        branch_im_q[branch] <= finish(older_im_q[branch], late_im[branch]);
      end
    end
  end

  // Start the transform once the window holds samples from after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q         <= '0;
      fft_in_valid_q <= 1'b0;
    end else begin
      if (in.first && !warm) begin
        seen_q <= seen_q + 1'b1;
      end
      fft_in_valid_q <= !in.first && warm;
    end
  end

  assign warm = (seen_q == SEEN_WARM);

  tbx_fft16 #(
      .CFG       (CFG),
      .IN_BITS   (BRANCH_BITS),
      .OUT_BITS  (FFT_OUT_BITS),
      .TICK_DELAY(FRONT_END_CYCLES + 1)
  ) u_fft (
      .clk      (clk),
      .rst_n    (rst_n),
      .tick     (tick),
      .in_valid (fft_in_valid_q),
      .in_re    (branch_re_q),
      .in_im    (branch_im_q),
      .out_valid(fft_out_valid),
      .out_re   (bin_re),
      .out_im   (bin_im)
  );

  // Collect over-range per group of eight samples and stretch it over the window
  assign group_ovr = in.ovr[0] || (|ovr_hist_q[1]) || (|ovr_hist_q[2][LANES-1:1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovr_hist_q[1] <= '0;
      ovr_hist_q[2] <= '0;
      stretch_q     <= '0;
      flag_q        <= 1'b0;
    end else begin
      ovr_hist_q[1] <= in.ovr;
      ovr_hist_q[2] <= ovr_hist_q[1];
      if (in.first) begin
        flag_q <= group_ovr || (stretch_q != '0);
        if (group_ovr) begin
          stretch_q <= STRETCH;
        end else if (stretch_q != '0) begin
          stretch_q <= stretch_q - 1'b1;
        end
      end
    end
  end

  // Carry the flag and the parity alongside the transform
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage <= FFT_LATENCY; stage++) begin
        side_flag_q[stage] <= 1'b0;
        side_odd_q[stage]  <= 1'b0;
      end
    end else begin
      if (!in.first) begin
        side_flag_q[0] <= flag_q;
        side_odd_q[0]  <= in.parity;
      end
      for (int stage = 1; stage <= FFT_LATENCY; stage++) begin
        side_flag_q[stage] <= side_flag_q[stage-1];
        side_odd_q[stage]  <= side_odd_q[stage-1];
      end
    end
  end

  // Rotate odd channels of odd outputs, round and saturate
  // Negating after the rounding equals adding 2 to the complement of the bin.
  for (genvar chan = 0; chan < BRANCHES; chan++) begin : g_out
    logic                         negate;
    logic signed [ROUND_BITS-1:0] turned_re;
    logic signed [ROUND_BITS-1:0] turned_im;
    logic signed [ROUND_BITS-1:0] rounded_re;
    logic signed [ROUND_BITS-1:0] rounded_im;

    assign negate     = (chan % 2 == 1) && side_odd_q[FFT_LATENCY];
    assign turned_re  = negate ? ROUND_BITS'(~bin_re[chan]) : ROUND_BITS'(bin_re[chan]);
    assign turned_im  = negate ? ROUND_BITS'(~bin_im[chan]) : ROUND_BITS'(bin_im[chan]);
    assign rounded_re = (turned_re + OUT_HALF) >>> OUT_FRAC;
    assign rounded_im = (turned_im + OUT_HALF) >>> OUT_FRAC;

    always_ff @(posedge clk) begin
      if (fft_out_valid) begin
        chan_q[chan].re <= clamp(wide_sample_t'(rounded_re));
        chan_q[chan].im <= clamp(wide_sample_t'(rounded_im));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovr_q <= 1'b0;
    end else if (fft_out_valid) begin
      ovr_q <= side_flag_q[FFT_LATENCY];
    end
  end

  assign out.chan = chan_q;
  assign out.ovr  = ovr_q;

`ifndef SYNTHESIS
  logic checks_off;
  assign checks_off = !rst_n;

  // Follow counter loads down the front end and the transform
  // A load that shortens a channel sample gives two first cycles in a row, the second of them in
  // the load cycle. in.first shows them FRONT_END_CYCLES cycles later and fft_out_valid, which marks
  // second cycles, OUTPUT_DELAY cycles later, so its last mark on the old phase comes
  // OUTPUT_DELAY - 2 cycles after the load. Bit k of load_q turns off a check of the cycle k cycles
  // after the load, because disable iff sees the values that follow the clock edge.
  localparam int unsigned OUTPUT_DELAY = FRONT_END_CYCLES + 1 + FFT_LATENCY;

  logic [OUTPUT_DELAY-2:0] load_q;
  logic [OUTPUT_DELAY-1:0] load_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q <= '0;
    end else begin
      load_q <= {load_q[OUTPUT_DELAY-3:0], tick.load};
    end
  end

  if (TAPS != 8 || PROTO_TAPS != TAPS * BRANCHES) begin : g_taps_check
    $error("tbx_anly: the tap schedule is written for 8 taps of 16 branches");
  end

  // Also skip on the neighbouring bit, because simulators differ in whether disable iff sees
  // the values before or after the clock edge.
  assign load_seen = {load_q, tick.load};

  a_flag_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(out.ovr))
  else $error("tbx_anly: unknown over-range flag");

  a_input_control_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown({in.first, in.ovr}))
  else $error("tbx_anly: unknown input control");

  a_words_alternate :
  assert property (@(posedge clk) disable iff (checks_off || load_seen[FRONT_END_CYCLES + 1]
      || load_seen[FRONT_END_CYCLES])
      warm |-> in.first != $past(
      in.first
  ))
  else $error("tbx_anly: input words out of step");

  a_transform_latency :
  assert property (@(posedge clk) disable iff (checks_off)
      fft_in_valid_q |-> ##FFT_LATENCY fft_out_valid)
  else $error("tbx_anly: transform latency is not %0d", FFT_LATENCY);

  a_transform_source :
  assert property (@(posedge clk) disable iff (checks_off) fft_out_valid |-> $past(
      fft_in_valid_q, FFT_LATENCY
  ))
  else $error("tbx_anly: transform output without a matching input");

  a_output_at_boundary :
  assert property (@(posedge clk) disable iff (checks_off || load_seen != '0)
      fft_out_valid |-> !tick.cs_first)
  else $error("tbx_anly: output does not change at a channel-sample start");

  a_branches_known :
  assert property (@(posedge clk) disable iff (checks_off) fft_in_valid_q |-> !$isunknown(
      {branch_re_q[0], branch_im_q[0]}
  ))
  else $error("tbx_anly: unknown branch output");
`endif

endmodule
