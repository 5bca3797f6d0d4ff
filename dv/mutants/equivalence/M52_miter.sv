// Analysis bank against its mutant

module tbx_anly_miter
  import tbx_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input tick_t   tick,
    input fe_out_t in
);

  localparam int unsigned FFT_LATENCY = 7;

  anly_out_t gold_out;
  anly_out_t gate_out;
  logic      started = 1'b0;

  tbx_anly #(
      .CFG  (CFG_BUILD),
      .req_t(fe_out_t),
      .rsp_t(anly_out_t)
  ) gold (
      .clk  (clk),
      .rst_n(rst_n),
      .tick (tick),
      .in   (in),
      .out  (gold_out)
  );

  tbx_anly_gate #(
      .CFG  (CFG_BUILD),
      .req_t(fe_out_t),
      .rsp_t(anly_out_t)
  ) gate (
      .clk  (clk),
      .rst_n(rst_n),
      .tick (tick),
      .in   (in),
      .out  (gate_out)
  );

  // Reset once at the start, then let reset come and go
  always_ff @(posedge clk) started <= 1'b1;

  // Compare every output out of reset
  always_comb begin
    if (!started) assume (!rst_n);
    if (started && rst_n) assert (gold_out == gate_out);
  end

  // Check the parity stages equal wherever a transform result will pick them up
  always_comb begin
    if (started) begin
      assert (!gold.fft_in_valid_q || gold.side_odd_q[0] == gate.side_odd_q[0]);
      for (int stage = 1; stage <= FFT_LATENCY; stage++) begin
        assert (!gold.u_fft.valid_pipe[stage-1] || gold.side_odd_q[stage] == gate.side_odd_q[stage]);
      end
    end
  end

endmodule
