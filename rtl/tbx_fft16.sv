// Sixteen-point transform

module tbx_fft16 #(
    // The transform is the same in every build
    /* verilator lint_off UNUSEDPARAM */
    parameter tbx_pkg::cfg_t CFG = tbx_pkg::CFG_PRODUCT,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned IN_BITS = 16,
    parameter int unsigned OUT_BITS = IN_BITS + 5,
    // Cycles by which in_valid follows the time base, for the checks only
    parameter int unsigned TICK_DELAY = 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // The time base only lets the checks skip a counter load
    /* verilator lint_off UNUSEDSIGNAL */
    input  tbx_pkg::tick_t                tick,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          in_valid,
    input  logic signed    [ IN_BITS-1:0] in_re    [16],
    input  logic signed    [ IN_BITS-1:0] in_im    [16],
    output logic                          out_valid,
    output logic signed    [OUT_BITS-1:0] out_re   [16],
    output logic signed    [OUT_BITS-1:0] out_im   [16]
);

  localparam int unsigned FFT_LATENCY = 7;

  localparam int unsigned RADIX = 4;
  localparam int unsigned HALF_BITS = IN_BITS + 1;
  localparam int unsigned A_BITS = IN_BITS + 2;
  localparam int unsigned B_BITS = IN_BITS + 3;
  localparam int unsigned TWIDDLE_BITS = 16;
  localparam int unsigned TWIDDLE_FRAC = 14;
  localparam int unsigned QUARTER_BITS = B_BITS + 1;
  localparam int unsigned F_BITS = B_BITS + 2;

  // Each twiddle product is formed as two partial products, of the low SPLIT_BITS bits
  // of A and of the rest, which keeps every carry chain under 30 bits.
  localparam int unsigned SPLIT_BITS = 10;
  localparam int unsigned SPLIT_SHIFT = TWIDDLE_FRAC - SPLIT_BITS;
  localparam int unsigned LOW_PROD_BITS = SPLIT_BITS + 1 + TWIDDLE_BITS;
  localparam int unsigned HIGH_PROD_BITS = A_BITS - SPLIT_BITS + TWIDDLE_BITS;
  localparam int unsigned LOW_FULL_BITS = LOW_PROD_BITS + 2;
  localparam int unsigned HIGH_FULL_BITS = HIGH_PROD_BITS + 1;

  localparam logic signed [LOW_FULL_BITS-1:0] TWIDDLE_HALF = LOW_FULL_BITS'(1 << (TWIDDLE_FRAC - 1));

  // Twiddles T[k] for k = 0 to 9
  localparam logic signed [TWIDDLE_BITS-1:0] TWIDDLE_RE[10] = '{
      16'sd16384,
      16'sd15137,
      16'sd11585,
      16'sd6270,
      16'sd0,
      -16'sd6270,
      -16'sd11585,
      -16'sd15137,
      -16'sd16384,
      -16'sd15137
  };
  localparam logic signed [TWIDDLE_BITS-1:0] TWIDDLE_IM[10] = '{
      16'sd0,
      16'sd6270,
      16'sd11585,
      16'sd15137,
      16'sd16384,
      16'sd15137,
      16'sd11585,
      16'sd6270,
      16'sd0,
      -16'sd6270
  };

  logic [FFT_LATENCY-1:0] valid_pipe;

  logic signed [HALF_BITS-1:0] even_sum_re[RADIX];
  logic signed [HALF_BITS-1:0] even_sum_im[RADIX];
  logic signed [HALF_BITS-1:0] even_diff_re[RADIX];
  logic signed [HALF_BITS-1:0] even_diff_im[RADIX];
  logic signed [HALF_BITS-1:0] odd_sum_re[RADIX];
  logic signed [HALF_BITS-1:0] odd_sum_im[RADIX];
  logic signed [HALF_BITS-1:0] odd_diff_re[RADIX];
  logic signed [HALF_BITS-1:0] odd_diff_im[RADIX];

  logic signed [A_BITS-1:0] a_re[RADIX][RADIX];
  logic signed [A_BITS-1:0] a_im[RADIX][RADIX];

  logic signed [B_BITS-1:0] b_re[RADIX][RADIX];
  logic signed [B_BITS-1:0] b_im[RADIX][RADIX];

  logic signed [QUARTER_BITS-1:0] even_sum2_re[RADIX];
  logic signed [QUARTER_BITS-1:0] even_sum2_im[RADIX];
  logic signed [QUARTER_BITS-1:0] even_diff2_re[RADIX];
  logic signed [QUARTER_BITS-1:0] even_diff2_im[RADIX];
  logic signed [QUARTER_BITS-1:0] odd_sum2_re[RADIX];
  logic signed [QUARTER_BITS-1:0] odd_sum2_im[RADIX];
  logic signed [QUARTER_BITS-1:0] odd_diff2_re[RADIX];
  logic signed [QUARTER_BITS-1:0] odd_diff2_im[RADIX];

  // Delay the valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[FFT_LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = valid_pipe[FFT_LATENCY-1];

  for (genvar b = 0; b < RADIX; b++) begin : g_first
    // Pair inputs 4a + b two apart in a
    always_ff @(posedge clk) begin
      even_sum_re[b]  <= HALF_BITS'(in_re[b]) + HALF_BITS'(in_re[b+8]);
      even_sum_im[b]  <= HALF_BITS'(in_im[b]) + HALF_BITS'(in_im[b+8]);
      even_diff_re[b] <= HALF_BITS'(in_re[b]) - HALF_BITS'(in_re[b+8]);
      even_diff_im[b] <= HALF_BITS'(in_im[b]) - HALF_BITS'(in_im[b+8]);
      odd_sum_re[b]   <= HALF_BITS'(in_re[b+4]) + HALF_BITS'(in_re[b+12]);
      odd_sum_im[b]   <= HALF_BITS'(in_im[b+4]) + HALF_BITS'(in_im[b+12]);
      odd_diff_re[b]  <= HALF_BITS'(in_re[b+4]) - HALF_BITS'(in_re[b+12]);
      odd_diff_im[b]  <= HALF_BITS'(in_im[b+4]) - HALF_BITS'(in_im[b+12]);
    end

    // Combine into A[b][s]
    always_ff @(posedge clk) begin
      a_re[b][0] <= A_BITS'(even_sum_re[b]) + A_BITS'(odd_sum_re[b]);
      a_im[b][0] <= A_BITS'(even_sum_im[b]) + A_BITS'(odd_sum_im[b]);
      a_re[b][2] <= A_BITS'(even_sum_re[b]) - A_BITS'(odd_sum_re[b]);
      a_im[b][2] <= A_BITS'(even_sum_im[b]) - A_BITS'(odd_sum_im[b]);
      a_re[b][1] <= A_BITS'(even_diff_re[b]) - A_BITS'(odd_diff_im[b]);
      a_im[b][1] <= A_BITS'(even_diff_im[b]) + A_BITS'(odd_diff_re[b]);
      a_re[b][3] <= A_BITS'(even_diff_re[b]) + A_BITS'(odd_diff_im[b]);
      a_im[b][3] <= A_BITS'(even_diff_im[b]) - A_BITS'(odd_diff_re[b]);
    end
  end

  for (genvar b = 0; b < RADIX; b++) begin : g_twiddle
    for (genvar s = 0; s < RADIX; s++) begin : g_point
      localparam int unsigned K = b * s;

      if (K % RADIX != 0) begin : g_multiply
        localparam logic signed [TWIDDLE_BITS-1:0] TR = TWIDDLE_RE[K];
        localparam logic signed [TWIDDLE_BITS-1:0] TI = TWIDDLE_IM[K];

        logic signed [         SPLIT_BITS:0] low_re;
        logic signed [         SPLIT_BITS:0] low_im;
        logic signed [A_BITS-SPLIT_BITS-1:0] high_re;
        logic signed [A_BITS-SPLIT_BITS-1:0] high_im;
        logic signed [    LOW_PROD_BITS-1:0] low_rr;
        logic signed [    LOW_PROD_BITS-1:0] low_ii;
        logic signed [    LOW_PROD_BITS-1:0] low_ri;
        logic signed [    LOW_PROD_BITS-1:0] low_ir;
        logic signed [   HIGH_PROD_BITS-1:0] high_rr;
        logic signed [   HIGH_PROD_BITS-1:0] high_ii;
        logic signed [   HIGH_PROD_BITS-1:0] high_ri;
        logic signed [   HIGH_PROD_BITS-1:0] high_ir;
        logic signed [    LOW_FULL_BITS-1:0] low_full_re;
        logic signed [    LOW_FULL_BITS-1:0] low_full_im;
        logic signed [   HIGH_FULL_BITS-1:0] high_full_re;
        logic signed [   HIGH_FULL_BITS-1:0] high_full_im;
        logic        [        SPLIT_SHIFT:0] carry_re;
        logic        [        SPLIT_SHIFT:0] carry_im;

        assign low_re  = {1'b0, a_re[b][s][SPLIT_BITS-1:0]};
        assign low_im  = {1'b0, a_im[b][s][SPLIT_BITS-1:0]};
        assign high_re = a_re[b][s][A_BITS-1:SPLIT_BITS];
        assign high_im = a_im[b][s][A_BITS-1:SPLIT_BITS];

        // Multiply both parts of A by T[b s]
        always_ff @(posedge clk) begin
          low_rr  <= LOW_PROD_BITS'(low_re) * LOW_PROD_BITS'(TR);
          low_ii  <= LOW_PROD_BITS'(low_im) * LOW_PROD_BITS'(TI);
          low_ri  <= LOW_PROD_BITS'(low_re) * LOW_PROD_BITS'(TI);
          low_ir  <= LOW_PROD_BITS'(low_im) * LOW_PROD_BITS'(TR);
          high_rr <= HIGH_PROD_BITS'(high_re) * HIGH_PROD_BITS'(TR);
          high_ii <= HIGH_PROD_BITS'(high_im) * HIGH_PROD_BITS'(TI);
          high_ri <= HIGH_PROD_BITS'(high_re) * HIGH_PROD_BITS'(TI);
          high_ir <= HIGH_PROD_BITS'(high_im) * HIGH_PROD_BITS'(TR);
        end

        // Combine partial products of each part, with the rounding constant in the low one
        always_ff @(posedge clk) begin
          low_full_re  <= LOW_FULL_BITS'(low_rr) - LOW_FULL_BITS'(low_ii) + TWIDDLE_HALF;
          low_full_im  <= LOW_FULL_BITS'(low_ri) + LOW_FULL_BITS'(low_ir) + TWIDDLE_HALF;
          high_full_re <= HIGH_FULL_BITS'(high_rr) - HIGH_FULL_BITS'(high_ii);
          high_full_im <= HIGH_FULL_BITS'(high_ri) + HIGH_FULL_BITS'(high_ir);
        end

        // Round off the twiddle fraction. Only bits SPLIT_BITS and up of the low part
        // meet the high part below the cut, and they give a carry of 0 or 1.
        assign carry_re = (SPLIT_SHIFT + 1)'(high_full_re[SPLIT_SHIFT-1:0])
            + (SPLIT_SHIFT + 1)'(low_full_re[TWIDDLE_FRAC-1:SPLIT_BITS]);
        assign carry_im = (SPLIT_SHIFT + 1)'(high_full_im[SPLIT_SHIFT-1:0])
            + (SPLIT_SHIFT + 1)'(low_full_im[TWIDDLE_FRAC-1:SPLIT_BITS]);

        always_ff @(posedge clk) begin
          b_re[b][s] <= B_BITS'(high_full_re >>> SPLIT_SHIFT) + B_BITS'(low_full_re >>> TWIDDLE_FRAC)
              + B_BITS'(carry_re[SPLIT_SHIFT]);
          b_im[b][s] <= B_BITS'(high_full_im >>> SPLIT_SHIFT) + B_BITS'(low_full_im >>> TWIDDLE_FRAC)
              + B_BITS'(carry_im[SPLIT_SHIFT]);
        end
      end else begin : g_rotate
        logic signed [A_BITS-1:0] delay_re[2];
        logic signed [A_BITS-1:0] delay_im[2];

        // Delay to match the multiplier, then rotate by a power of j
        always_ff @(posedge clk) begin
          delay_re[0] <= a_re[b][s];
          delay_im[0] <= a_im[b][s];
          delay_re[1] <= delay_re[0];
          delay_im[1] <= delay_im[0];
        end

        if (K == 0) begin : g_one
          always_ff @(posedge clk) begin
            b_re[b][s] <= B_BITS'(delay_re[1]);
            b_im[b][s] <= B_BITS'(delay_im[1]);
          end
        end else begin : g_plus_j
          always_ff @(posedge clk) begin
            b_re[b][s] <= -B_BITS'(delay_im[1]);
            b_im[b][s] <= B_BITS'(delay_re[1]);
          end
        end
      end
    end
  end

  for (genvar s = 0; s < RADIX; s++) begin : g_last
    // Pair B[b][s] two apart in b
    always_ff @(posedge clk) begin
      even_sum2_re[s]  <= QUARTER_BITS'(b_re[0][s]) + QUARTER_BITS'(b_re[2][s]);
      even_sum2_im[s]  <= QUARTER_BITS'(b_im[0][s]) + QUARTER_BITS'(b_im[2][s]);
      even_diff2_re[s] <= QUARTER_BITS'(b_re[0][s]) - QUARTER_BITS'(b_re[2][s]);
      even_diff2_im[s] <= QUARTER_BITS'(b_im[0][s]) - QUARTER_BITS'(b_im[2][s]);
      odd_sum2_re[s]   <= QUARTER_BITS'(b_re[1][s]) + QUARTER_BITS'(b_re[3][s]);
      odd_sum2_im[s]   <= QUARTER_BITS'(b_im[1][s]) + QUARTER_BITS'(b_im[3][s]);
      odd_diff2_re[s]  <= QUARTER_BITS'(b_re[1][s]) - QUARTER_BITS'(b_re[3][s]);
      odd_diff2_im[s]  <= QUARTER_BITS'(b_im[1][s]) - QUARTER_BITS'(b_im[3][s]);
    end

    // Combine into F[s + 4t]
    always_ff @(posedge clk) begin
      out_re[s]    <= OUT_BITS'(F_BITS'(even_sum2_re[s]) + F_BITS'(odd_sum2_re[s]));
      out_im[s]    <= OUT_BITS'(F_BITS'(even_sum2_im[s]) + F_BITS'(odd_sum2_im[s]));
      out_re[s+8]  <= OUT_BITS'(F_BITS'(even_sum2_re[s]) - F_BITS'(odd_sum2_re[s]));
      out_im[s+8]  <= OUT_BITS'(F_BITS'(even_sum2_im[s]) - F_BITS'(odd_sum2_im[s]));
      out_re[s+4]  <= OUT_BITS'(F_BITS'(even_diff2_re[s]) - F_BITS'(odd_diff2_im[s]));
      out_im[s+4]  <= OUT_BITS'(F_BITS'(even_diff2_im[s]) + F_BITS'(odd_diff2_re[s]));
      out_re[s+12] <= OUT_BITS'(F_BITS'(even_diff2_re[s]) + F_BITS'(odd_diff2_im[s]));
      out_im[s+12] <= OUT_BITS'(F_BITS'(even_diff2_im[s]) - F_BITS'(odd_diff2_re[s]));
    end
  end

`ifndef SYNTHESIS
  logic checks_off;
  assign checks_off = !rst_n;

  logic in_known;
  logic out_known;

  always_comb begin
    in_known  = 1'b1;
    out_known = 1'b1;
    for (int p = 0; p < RADIX * RADIX; p++) begin
      in_known  = in_known && !$isunknown({in_re[p], in_im[p]});
      out_known = out_known && !$isunknown({out_re[p], out_im[p]});
    end
  end

  // Known input gives known output one latency later
  a_out_known :
  assert property (@(posedge clk) disable iff (checks_off)
      (in_valid && in_known) |-> ##FFT_LATENCY out_known)
  else $error("tbx_fft16: unknown output from a known input");

  // Follow counter loads to the input
  // A load that shortens a channel sample can give two input cycles in a row, and in_valid shows
  // them TICK_DELAY cycles later. Bit k of load_q turns off the check that starts k cycles after
  // the load, because disable iff sees the values that follow the clock edge.
  logic [TICK_DELAY-1:0] load_q;
  logic [  TICK_DELAY:0] load_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q <= '0;
    end else begin
      load_q <= TICK_DELAY'({load_q, tick.load});
    end
  end

  // Also skip on the neighbouring bit, because simulators differ in whether disable iff sees
  // the values before or after the clock edge.
  assign load_seen = {load_q, tick.load};

  a_in_valid_spacing :
  assert property (@(posedge clk) disable iff (checks_off || load_seen[TICK_DELAY]
      || load_seen[TICK_DELAY-1])
      in_valid |=> !in_valid)
  else $error("tbx_fft16: valid on consecutive cycles");

  if (OUT_BITS < F_BITS) begin : g_width_check
    $error("tbx_fft16: OUT_BITS must be at least IN_BITS + 5");
  end
`endif

endmodule
