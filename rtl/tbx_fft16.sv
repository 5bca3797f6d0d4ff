// Sixteen-point transform

module tbx_fft16 #(
    // The transform is the same in every build
    /* verilator lint_off UNUSEDPARAM */
    parameter tbx_pkg::cfg_t CFG = tbx_pkg::CFG_PRODUCT,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned IN_BITS = 16,
    parameter int unsigned OUT_BITS = IN_BITS + 5
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  logic signed [ IN_BITS-1:0] in_re    [16],
    input  logic signed [ IN_BITS-1:0] in_im    [16],
    output logic                       out_valid,
    output logic signed [OUT_BITS-1:0] out_re   [16],
    output logic signed [OUT_BITS-1:0] out_im   [16]
);

  localparam int unsigned FFT_LATENCY = 7;

  localparam int unsigned RADIX = 4;
  localparam int unsigned HALF_BITS = IN_BITS + 1;
  localparam int unsigned A_BITS = IN_BITS + 2;
  localparam int unsigned B_BITS = IN_BITS + 3;
  localparam int unsigned TWIDDLE_BITS = 16;
  localparam int unsigned TWIDDLE_FRAC = 14;
  localparam int unsigned PROD_BITS = A_BITS + TWIDDLE_BITS;
  localparam int unsigned QUARTER_BITS = B_BITS + 1;
  localparam int unsigned F_BITS = B_BITS + 2;

  localparam logic signed [PROD_BITS-1:0] TWIDDLE_HALF = PROD_BITS'(1 << (TWIDDLE_FRAC - 1));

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

  logic signed [PROD_BITS-1:0] prod_rr[RADIX][RADIX];
  logic signed [PROD_BITS-1:0] prod_ii[RADIX][RADIX];
  logic signed [PROD_BITS-1:0] prod_ri[RADIX][RADIX];
  logic signed [PROD_BITS-1:0] prod_ir[RADIX][RADIX];

  logic signed [PROD_BITS-1:0] full_re[RADIX][RADIX];
  logic signed [PROD_BITS-1:0] full_im[RADIX][RADIX];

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
        localparam logic signed [PROD_BITS-1:0] TR = PROD_BITS'(TWIDDLE_RE[K]);
        localparam logic signed [PROD_BITS-1:0] TI = PROD_BITS'(TWIDDLE_IM[K]);

        // Multiply by T[b s]
        always_ff @(posedge clk) begin
          prod_rr[b][s] <= PROD_BITS'(a_re[b][s]) * TR;
          prod_ii[b][s] <= PROD_BITS'(a_im[b][s]) * TI;
          prod_ri[b][s] <= PROD_BITS'(a_re[b][s]) * TI;
          prod_ir[b][s] <= PROD_BITS'(a_im[b][s]) * TR;
        end

        // Combine partial products
        always_ff @(posedge clk) begin
          full_re[b][s] <= prod_rr[b][s] - prod_ii[b][s];
          full_im[b][s] <= prod_ri[b][s] + prod_ir[b][s];
        end

        // Round off the twiddle fraction
        always_ff @(posedge clk) begin
          b_re[b][s] <= B_BITS'((full_re[b][s] + TWIDDLE_HALF) >>> TWIDDLE_FRAC);
          b_im[b][s] <= B_BITS'((full_im[b][s] + TWIDDLE_HALF) >>> TWIDDLE_FRAC);
        end
      end else begin : g_rotate
        // Delay to match the multiplier, then rotate by a power of j
        always_ff @(posedge clk) begin
          prod_rr[b][s] <= PROD_BITS'(a_re[b][s]);
          prod_ii[b][s] <= PROD_BITS'(a_im[b][s]);
          prod_ri[b][s] <= '0;
          prod_ir[b][s] <= '0;
          full_re[b][s] <= prod_rr[b][s];
          full_im[b][s] <= prod_ii[b][s];
        end

        if (K == 0) begin : g_one
          always_ff @(posedge clk) begin
            b_re[b][s] <= B_BITS'(full_re[b][s]);
            b_im[b][s] <= B_BITS'(full_im[b][s]);
          end
        end else begin : g_plus_j
          always_ff @(posedge clk) begin
            b_re[b][s] <= -B_BITS'(full_im[b][s]);
            b_im[b][s] <= B_BITS'(full_re[b][s]);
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

  a_in_valid_spacing :
  assert property (@(posedge clk) disable iff (checks_off) in_valid |=> !in_valid)
  else $error("tbx_fft16: valid on consecutive cycles");

  if (OUT_BITS < F_BITS) begin : g_width_check
    $error("tbx_fft16: OUT_BITS must be at least IN_BITS + 5");
  end
`endif

endmodule
