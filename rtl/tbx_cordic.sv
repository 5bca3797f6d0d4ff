// Three-iteration CORDIC

module tbx_cordic
  import tbx_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // The CORDIC is the same at every tone count.
    parameter cfg_t CFG = CFG_PRODUCT,
    // verilator lint_on UNUSEDPARAM
    parameter type req_t = logic [PHASE_BITS-1:0],
    parameter type rsp_t = lane_value_t
) (
    input  logic clk,
    input  logic rst_n,
    input  req_t theta,
    output rsp_t iq
);

  localparam int unsigned ITERATIONS = 3;
  localparam int unsigned XY_BITS = 9;
  localparam int unsigned Z_BITS = 15;
  localparam int unsigned RESIDUAL_BITS = 14;
  localparam int unsigned QUADRANT_BITS = 2;
  localparam int unsigned ROUND_SHIFT = 2;
  localparam int unsigned LATENCY = 5;
  localparam logic [PHASE_BITS-1:0] EIGHTH_TURN = 16'd8192;
  localparam logic signed [Z_BITS-1:0] RESIDUAL_CENTRE = 15'sd8192;
  localparam logic signed [XY_BITS-1:0] X_START = 9'sd76;
  localparam logic signed [XY_BITS-1:0] ROUND_HALF = 9'sd2;
  localparam logic signed [Z_BITS-1:0] ANGLE[ITERATIONS] = '{15'sd8192, 15'sd4836, 15'sd2555};

  typedef logic [QUADRANT_BITS-1:0] quadrant_t;
  typedef logic signed [XY_BITS-1:0] xy_t;
  typedef logic signed [Z_BITS-1:0] z_t;
  typedef logic signed [LANE_VALUE_BITS-1:0] value_t;

  localparam value_t CORDIC_MAX = 13'sd31;

  logic      [PHASE_BITS-1:0] turn;
  quadrant_t                  quadrant_q[ITERATIONS+1];
  z_t                         z_q       [  ITERATIONS];
  xy_t                        x_in      [  ITERATIONS];
  xy_t                        y_in      [  ITERATIONS];
  xy_t                        x_q       [  ITERATIONS];
  xy_t                        y_q       [  ITERATIONS];
  xy_t                        x_round;
  xy_t                        y_round;
  xy_t                        i_out;
  xy_t                        q_out;
  value_t                     i_value;
  value_t                     q_value;

  // Find the quadrant and residual angle
  assign turn = theta + EIGHTH_TURN;

  always_ff @(posedge clk) begin
    quadrant_q[0] <= turn[PHASE_BITS-1-:QUADRANT_BITS];
    z_q[0]        <= $signed({1'b0, turn[RESIDUAL_BITS-1:0]}) - RESIDUAL_CENTRE;
  end

  // Rotate three times
  assign x_in[0] = X_START;
  assign y_in[0] = '0;

  for (genvar step = 1; step < ITERATIONS; step++) begin : g_feed
    assign x_in[step] = x_q[step-1];
    assign y_in[step] = y_q[step-1];
  end

  for (genvar step = 0; step < ITERATIONS; step++) begin : g_step
    always_ff @(posedge clk) begin
      quadrant_q[step+1] <= quadrant_q[step];
      if (!z_q[step][Z_BITS-1]) begin
        x_q[step] <= x_in[step] - (y_in[step] >>> step);
        y_q[step] <= y_in[step] + (x_in[step] >>> step);
      end else begin
        x_q[step] <= x_in[step] + (y_in[step] >>> step);
        y_q[step] <= y_in[step] - (x_in[step] >>> step);
      end
    end

    // The last residual angle is never used, so no register is kept for it.
    if (step + 1 < ITERATIONS) begin : g_angle
      always_ff @(posedge clk) begin
        if (!z_q[step][Z_BITS-1]) z_q[step+1] <= z_q[step] - ANGLE[step];
        else z_q[step+1] <= z_q[step] + ANGLE[step];
      end
    end
  end

  // Round and unfold the quadrant
  assign x_round = (x_q[ITERATIONS-1] + ROUND_HALF) >>> ROUND_SHIFT;
  assign y_round = (y_q[ITERATIONS-1] + ROUND_HALF) >>> ROUND_SHIFT;

  always_comb begin
    unique case (quadrant_q[ITERATIONS])
      2'd0: begin
        i_out = x_round;
        q_out = y_round;
      end
      2'd1: begin
        i_out = -y_round;
        q_out = x_round;
      end
      2'd2: begin
        i_out = -x_round;
        q_out = -y_round;
      end
      default: begin
        i_out = y_round;
        q_out = -x_round;
      end
    endcase
  end

  assign i_value = value_t'(i_out);
  assign q_value = value_t'(q_out);

  always_ff @(posedge clk) begin
    iq.re <= i_value;
    iq.im <= q_value;
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the asynchronous reset on purpose to stay quiet during reset.
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      theta
  ) |-> ##LATENCY !$isunknown(
      iq
  ))
  else $error("CORDIC output unknown for a known angle");

  a_range :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      iq
  ) |->
      (iq.re <= CORDIC_MAX && iq.re >= -CORDIC_MAX && iq.im <= CORDIC_MAX && iq.im >= -CORDIC_MAX))
  else $error("CORDIC output outside the 6-bit range");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
