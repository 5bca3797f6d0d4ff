// Sweep sequencer

module tbx_sweep
  import tbx_pkg::*;
#(
    // The sequencer does not depend on the tone count.
    /* verilator lint_off UNUSEDPARAM */
    parameter cfg_t CFG   = CFG_PRODUCT,
    /* verilator lint_on UNUSEDPARAM */
    parameter type  req_t = logic,
    parameter type  rsp_t = logic
) (
    input  logic clk,
    input  logic rst_n,
    input  req_t req,
    output rsp_t rsp
);

  // The step plus 32 N lies in [0, 64 N), so six conditional subtractions reduce it modulo N
  localparam int unsigned REDUCE_STEPS = 6;
  localparam int unsigned REDUCE_BITS = WINDOW_BITS + REDUCE_STEPS;
  localparam int unsigned SHIFT_BITS = $clog2(REDUCE_STEPS);
  localparam logic [SHIFT_BITS-1:0] FIRST_SHIFT = SHIFT_BITS'(REDUCE_STEPS - 1);

  logic                   running;
  logic                   returning;
  logic                   end_return;
  logic [ SWEEP_BITS-1:0] windows;
  logic [ SWEEP_BITS-1:0] steps;
  logic [ SWEEP_BITS-1:0] index;
  logic [WINDOW_BITS-1:0] n;
  logic [WINDOW_BITS-1:0] step_mod;
  logic [WINDOW_BITS-1:0] offset;
  logic [  WINDOW_BITS:0] offset_sum;
  logic [WINDOW_BITS+1:0] offset_wrap;
  logic [WINDOW_BITS-1:0] offset_next;
  logic                   late;

  logic                   reducing;
  logic [ SHIFT_BITS-1:0] reduce_shift;
  logic [REDUCE_BITS-1:0] reduce_divisor;
  logic [REDUCE_BITS-1:0] reduce_value;
  logic [  REDUCE_BITS:0] reduce_difference;
  logic [REDUCE_BITS-1:0] reduce_next;

  logic                   armed;
  logic                   waiting;
  logic                   overdue;
  logic                   sweep_landed;
  logic                   last_landed;
  logic                   pass;
  logic                   cancel;

  // Arm each step K - 1 starts after the landing before it
  tbx_step_arm #(
      .COUNT_BITS(SWEEP_BITS)
  ) u_step_arm (
      .clk      (clk),
      .rst_n    (rst_n),
      .go       (req.go),
      .landed   (sweep_landed),
      .win_start(req.win_start),
      .staged   (req.staged),
      .windows  (windows),
      .armed    (armed),
      .waiting  (waiting),
      .overdue  (overdue)
  );

  assign sweep_landed = running && req.landed;
  assign last_landed = returning || (index == steps && !end_return);
  assign pass = req.go || (sweep_landed && !req.stop && !last_landed);
  assign cancel = running && req.stop && !armed;

  // Offset of the next step, kept below N
  assign offset_sum = {1'b0, offset} + {1'b0, step_mod};
  assign offset_wrap = {1'b0, offset_sum} - {2'b00, n};
  assign offset_next = offset_wrap[WINDOW_BITS+1] ? offset_sum[WINDOW_BITS-1:0]
                                                  : offset_wrap[WINDOW_BITS-1:0];

  // Reduce the step modulo N after GO
  // The divisor register holds N shifted left by reduce_shift and moves right one place a step,
  // so no variable shift sits in front of the subtract.
  assign reduce_difference = {1'b0, reduce_value} - {1'b0, reduce_divisor};
  assign reduce_next = reduce_difference[REDUCE_BITS] ? reduce_value
                                                      : reduce_difference[REDUCE_BITS-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reducing       <= 1'b0;
      reduce_shift   <= '0;
      reduce_divisor <= '0;
      reduce_value   <= '0;
      step_mod       <= '0;
    end else if (req.go) begin
      reducing <= 1'b1;
      reduce_shift <= FIRST_SHIFT;
      reduce_divisor <= REDUCE_BITS'(req.n) << (REDUCE_STEPS - 1);
      reduce_value <= REDUCE_BITS'($signed(req.step)) + (REDUCE_BITS'(req.n) << (REDUCE_STEPS - 1));
    end else if (reducing) begin
      reduce_value   <= reduce_next;
      reduce_shift   <= reduce_shift - 1'b1;
      reduce_divisor <= reduce_divisor >> 1;
      if (reduce_shift == '0) begin
        reducing <= 1'b0;
        step_mod <= reduce_next[WINDOW_BITS-1:0];
      end
    end
  end

  // Sequence the steps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running    <= 1'b0;
      returning  <= 1'b0;
      end_return <= 1'b0;
      windows    <= SWEEP_BITS'(1);
      steps      <= SWEEP_BITS'(1);
      index      <= '0;
      n          <= WINDOW_BITS'(N_RESET);
      offset     <= '0;
      late       <= 1'b0;
    end else if (req.go) begin
      running    <= 1'b1;
      returning  <= 1'b0;
      end_return <= req.end_return;
      windows    <= req.windows;
      steps      <= req.steps;
      index      <= SWEEP_BITS'(1);
      n          <= req.n;
      offset     <= '0;
      late       <= 1'b0;
    end else begin
      if (reducing && reduce_shift == '0) begin
        offset <= reduce_next[WINDOW_BITS-1:0];
      end

      if (sweep_landed && overdue) begin
        late <= 1'b1;
      end

      if (req.stop || (sweep_landed && last_landed)) begin
        running <= 1'b0;
      end else if (sweep_landed && index == steps) begin
        returning <= 1'b1;
        index     <= '0;
        offset    <= '0;
      end else if (sweep_landed) begin
        index  <= index + 1'b1;
        offset <= offset_next;
      end
    end
  end

  assign rsp.running = running;
  assign rsp.pass    = pass;
  assign rsp.cancel  = cancel;
  assign rsp.hold    = running && waiting;
  assign rsp.offset  = offset;
  assign rsp.index   = index;
  assign rsp.late    = late;

`ifndef SYNTHESIS
  // Keep the reset off the sampled signals
  logic checks_off;
  assign checks_off = !rst_n;

  a_go_idle :
  assert property (@(posedge clk) disable iff (checks_off) req.go |-> !running && !req.stop)
  else $error("tbx_sweep: GO while a sweep runs");

  a_settings_legal :
  assert property (@(posedge clk) disable iff (checks_off)
      running |-> windows != '0 && steps != '0 && index <= steps)
  else $error("tbx_sweep: step count or window count out of range");

  // Leave the reduced step out while it is reduced for the N of a new GO
  a_offset_below_n :
  assert property (@(posedge clk) disable iff (checks_off) offset < n && (reducing || step_mod < n))
  else $error("tbx_sweep: offset not below N");

  a_landed_armed :
  assert property (@(posedge clk) disable iff (checks_off) sweep_landed |-> armed)
  else $error("tbx_sweep: step landed before it was armed");

  a_divisor_shifted :
  assert property (@(posedge clk) disable iff (checks_off)
      reducing |-> reduce_divisor == REDUCE_BITS'(n) << reduce_shift)
  else $error("tbx_sweep: reduction divisor off N shifted by the step");

  // Hold the step of the last GO for the reduction check
  logic signed [SWEEP_BITS-1:0] step_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_seen <= '0;
    end else if (req.go) begin
      step_seen <= $signed(req.step);
    end
  end

  // Form the plain remainder, never negative
  int step_expected;
  assign step_expected = (int'(step_seen) % int'(n) + int'(n)) % int'(n);

  a_reduced_mod_n :
  assert property (@(posedge clk) disable iff (checks_off) !reducing && $past(
      reducing
  ) && !req.go |-> int'(step_mod) == step_expected)
  else $error("tbx_sweep: reduced step is not the step modulo N");

  a_reduced_in_time :
  assert property (@(posedge clk) disable iff (checks_off) req.go |-> ##[1:REDUCE_STEPS + 1] !reducing)
  else $error("tbx_sweep: step reduction late");
`endif

endmodule
