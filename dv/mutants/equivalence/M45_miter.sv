// Sweep sequencer against its mutant

module tbx_sweep_miter
  import tbx_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input sweep_req_t req
);

  sweep_rsp_t gold_rsp;
  sweep_rsp_t gate_rsp;
  logic       started = 1'b0;

  tbx_sweep #(
      .req_t(sweep_req_t),
      .rsp_t(sweep_rsp_t)
  ) gold (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req),
      .rsp  (gold_rsp)
  );

  tbx_sweep_gate #(
      .req_t(sweep_req_t),
      .rsp_t(sweep_rsp_t)
  ) gate (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req),
      .rsp  (gate_rsp)
  );

  // Reset once at the start, then let reset come and go
  always_ff @(posedge clk) started <= 1'b1;

  // Compare every output out of reset
  always_comb begin
    if (!started) assume (!rst_n);
    if (started && rst_n) assert (gold_rsp == gate_rsp);
  end

  // Hold every register of both copies equal but the mutated flag, which may differ only before
  // a sweep runs, so that the comparison is inductive
  always_comb begin
    if (started) begin
      assert (gold.running == gate.running);
      assert (gold.first_step == gate.first_step || !gold.running);
      assert (gold.returning == gate.returning);
      assert (gold.end_return == gate.end_return);
      assert (gold.windows == gate.windows);
      assert (gold.steps == gate.steps);
      assert (gold.index == gate.index);
      assert (gold.starts == gate.starts);
      assert (gold.n == gate.n);
      assert (gold.step_mod == gate.step_mod);
      assert (gold.offset == gate.offset);
      assert (gold.late == gate.late);
      assert (gold.reducing == gate.reducing);
      assert (gold.reduce_shift == gate.reduce_shift);
      assert (gold.reduce_divisor == gate.reduce_divisor);
      assert (gold.reduce_value == gate.reduce_value);
    end
  end

endmodule
