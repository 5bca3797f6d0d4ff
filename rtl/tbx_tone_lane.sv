// Tone lane

module tbx_tone_lane
  import tbx_pkg::*;
#(
    parameter cfg_t CFG = CFG_PRODUCT,
    parameter type req_t = stage_wr_t,
    parameter type rsp_t = lane_value_t,
    parameter int unsigned LANE = 0
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // The time base only lets the checks skip a counter load
    /* verilator lint_off UNUSEDSIGNAL */
    input  tick_t                       tick,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        first,
    input  logic                        win_start,
    input  logic                        land,
    input  logic                        land_late,
    input  logic                        run,
    input  excite_e                     excite,
    input  logic      [WINDOW_BITS-1:0] n_active,
    input  req_t                        stage,
    output rsp_t                        value,
    output ref_sign_t [            1:0] signs
);

  localparam int unsigned TONES_PER_LANE = 2;
  localparam int unsigned LANE_BITS = $clog2(CFG.tones / TONES_PER_LANE);
  localparam int unsigned SUM_BITS = WINDOW_BITS + 1;
  localparam int unsigned DIFF_BITS = SUM_BITS + 1;
  localparam int unsigned FULL_SCALE_SHIFT = 7;
  localparam int unsigned CORDIC_LATENCY = 5;
  localparam int unsigned EVEN = 0;
  localparam int unsigned ODD = 1;
  localparam logic signed [LANE_VALUE_BITS-1:0] SQUARE_VALUE = LANE_VALUE_BITS'(SQUARE_LEVEL);

  typedef struct packed {
    logic [PHASE_BITS-1:0]  wq;
    logic [WINDOW_BITS-1:0] wr;
    logic [PHASE_BITS-1:0]  offset;
    logic [AMP_BITS-1:0]    amp;
    logic                   enable;
  } param_t;

  logic                        first_q;
  logic                        start_q;
  logic                        land_q;
  logic                        land_late_q;
  logic                        run_q;
  excite_e                     excite_q;
  logic                        stage_hit;
  param_t                      staged      [TONES_PER_LANE];
  param_t                      active      [TONES_PER_LANE];
  logic      [ PHASE_BITS-1:0] phase_q     [TONES_PER_LANE];
  logic      [WINDOW_BITS-1:0] remainder_q [TONES_PER_LANE];
  logic      [   SUM_BITS-1:0] sum_q       [TONES_PER_LANE];
  logic                        carry_q     [TONES_PER_LANE];
  logic                        clear_q     [TONES_PER_LANE];
  logic      [ PHASE_BITS-1:0] theta_q;
  rsp_t                        iq;
  ref_sign_t                   square_q    [CORDIC_LATENCY];
  rsp_t                        square;
  rsp_t                        tone_iq;
  logic                        out_tone;
  logic      [   AMP_BITS-1:0] out_amp_q   [TONES_PER_LANE];
  logic                        out_enable_q[TONES_PER_LANE];
  logic      [   AMP_BITS-1:0] out_amp;
  logic                        out_enable;
  logic      [   AMP_BITS-1:0] shift;
  ref_sign_t                   sign_even_q;
  ref_sign_t                   sign_now;

  // Copy the control locally
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q     <= 1'b0;
      start_q     <= 1'b0;
      land_q      <= 1'b0;
      land_late_q <= 1'b0;
      run_q       <= 1'b0;
      excite_q    <= EXCITE_SINE;
    end else begin
      first_q     <= first;
      start_q     <= win_start;
      land_q      <= land;
      land_late_q <= land_late;
      run_q       <= run;
      excite_q    <= excite;
    end
  end

  // Stage and activate the parameters
  assign stage_hit = stage.valid && (stage.tone[LANE_BITS:1] == LANE_BITS'(LANE));

  // Each tone switches in its own slot, so that the odd tone's last angle before the landing
  // still sees the old offset. Amplitude and enable are copied again when the landing index
  // reaches the output stage.
  for (genvar tone = 0; tone < TONES_PER_LANE; tone++) begin : g_param
    logic slot;
    logic late_slot;

    assign slot      = (tone == EVEN) ? first_q : !first_q;
    assign late_slot = !first_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        staged[tone]       <= '0;
        active[tone]       <= '0;
        out_amp_q[tone]    <= '0;
        out_enable_q[tone] <= 1'b0;
      end else begin
        if (stage_hit && (stage.tone[0] == 1'(tone))) begin
          staged[tone] <= '{
              wq: stage.wq,
              wr: stage.wr,
              offset: stage.offset,
              amp: stage.amp,
              enable: stage.enable
          };
        end
        if (slot && land_q) active[tone] <= staged[tone];
        if (late_slot && land_late_q) begin
          out_amp_q[tone]    <= active[tone].amp;
          out_enable_q[tone] <= active[tone].enable;
        end
      end
    end
  end

  // Step the mixed-radix accumulators
  // The even tone takes its remainder step in the first cycle of the lane's channel sample and
  // its quotient step in the second. The odd tone runs one cycle behind.
  for (genvar tone = 0; tone < TONES_PER_LANE; tone++) begin : g_phase
    logic                 slot;
    logic [DIFF_BITS-1:0] diff;
    logic                 wrap;

    assign slot = (tone == EVEN) ? first_q : !first_q;
    assign diff = {1'b0, sum_q[tone]} - {2'b0, n_active};
    assign wrap = !diff[DIFF_BITS-1];

    always_ff @(posedge clk) begin
      if (slot) begin
        if (start_q) remainder_q[tone] <= '0;
        else if (wrap) remainder_q[tone] <= diff[WINDOW_BITS-1:0];
        else remainder_q[tone] <= sum_q[tone][WINDOW_BITS-1:0];
        carry_q[tone] <= wrap;
        clear_q[tone] <= start_q;
      end else begin
        if (clear_q[tone]) phase_q[tone] <= '0;
        else phase_q[tone] <= phase_q[tone] + active[tone].wq + PHASE_BITS'(carry_q[tone]);
        sum_q[tone] <= {1'b0, remainder_q[tone]} + {1'b0, active[tone].wr};
      end
    end
  end

  // Add the offset of the tone whose quotient was just updated
  always_ff @(posedge clk) begin
    if (first_q) theta_q <= phase_q[EVEN] + active[EVEN].offset;
    else theta_q <= phase_q[ODD] + active[ODD].offset;
  end

  tbx_cordic #(
      .CFG  (CFG),
      .req_t(logic [PHASE_BITS-1:0]),
      .rsp_t(rsp_t)
  ) u_cordic (
      .clk  (clk),
      .rst_n(rst_n),
      .theta(theta_q),
      .iq   (iq)
  );

  // Take the square wave's signs from the same angle
  always_ff @(posedge clk) begin
    square_q[0] <= '{
        sin_neg: theta_q[PHASE_BITS-1],
        cos_neg: theta_q[PHASE_BITS-1] ^ theta_q[PHASE_BITS-2]
    };
    for (int delay = 1; delay < CORDIC_LATENCY; delay++) square_q[delay] <= square_q[delay-1];
  end

  assign square.re = square_q[CORDIC_LATENCY-1].cos_neg ? -SQUARE_VALUE : SQUARE_VALUE;
  assign square.im = square_q[CORDIC_LATENCY-1].sin_neg ? -SQUARE_VALUE : SQUARE_VALUE;

  // Choose the tone of the mode in force
  always_comb begin
    if (excite_q == EXCITE_SQUARE) begin
      tone_iq  = square;
      sign_now = square_q[CORDIC_LATENCY-1];
    end else begin
      tone_iq  = iq;
      sign_now = '{sin_neg: iq.im[LANE_VALUE_BITS-1], cos_neg: iq.re[LANE_VALUE_BITS-1]};
    end
  end

  // Scale the tone and keep its reference signs
  assign out_tone   = !first_q;
  assign out_amp    = out_amp_q[out_tone];
  assign out_enable = out_enable_q[out_tone];
  assign shift      = AMP_BITS'(FULL_SCALE_SHIFT) - out_amp;

  always_ff @(posedge clk) begin
    if (run_q && out_enable) begin
      value.re <= tone_iq.re <<< shift;
      value.im <= tone_iq.im <<< shift;
    end else begin
      value <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (first_q) sign_even_q <= sign_now;
    else signs <= {sign_now, sign_even_q};
  end

`ifndef SYNTHESIS
  // Follow counter loads to the lane
  // A load that shortens a channel sample gives two first cycles in a row, and first_q shows
  // them FIRST_DELAY cycles later. Bit k + 1 of load_seen turns off the check that starts k
  // cycles after the load, because disable iff sees the values that follow the clock edge.
  localparam int unsigned FIRST_DELAY = 3;

  // Also skip on the neighbouring bit, because simulators differ in whether disable iff sees
  // the values before or after the clock edge. The count starts one step before zero, so that
  // a count of zero after reset is not taken for a load.
  logic [FIRST_DELAY:0] load_seen;

  tbx_count_jump #(
      .DEPTH      (FIRST_DELAY),
      .COUNT_RESET('0 - TIME_BITS'(SAMPLES_PER_CYCLE))
  ) u_count_jump (
      .clk  (clk),
      .rst_n(rst_n),
      .count(tick.count),
      .seen (load_seen)
  );

  // verilator lint_off SYNCASYNCNET
  // The assertions sample the asynchronous reset on purpose to stay quiet during reset.
  a_first_toggles :
  assert property (@(posedge clk) disable iff (!rst_n || load_seen[FIRST_DELAY]
      || load_seen[FIRST_DELAY-1])
      first_q |=> !first_q)
  else $error("lane %0d saw two first cycles in a row", LANE);

  a_iq_known :
  assert property (@(posedge clk) disable iff (!rst_n) run_q |-> !$isunknown(iq))
  else $error("lane %0d CORDIC output unknown while running", LANE);

  // The CORDIC's signs equal the square wave's at every angle, so this checks that both leave at
  // the same stage. An unknown angle can still give a known CORDIC output in simulation, so the
  // check waits until both are known.
  a_square_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {iq, square_q[CORDIC_LATENCY-1]}
  ) |-> square_q[CORDIC_LATENCY-1] == {iq.im[LANE_VALUE_BITS-1], iq.re[LANE_VALUE_BITS-1]})
  else $error("lane %0d square signs out of step with the CORDIC", LANE);

  a_value_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(value))
  else $error("lane %0d value unknown", LANE);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
