// Counter jump follower

module tbx_count_jump
  import tbx_pkg::*;
#(
    parameter int unsigned          DEPTH       = 1,
    parameter logic [TIME_BITS-1:0] COUNT_RESET = '0
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [TIME_BITS-1:0] count,
    output logic [    DEPTH:0]   seen
);

  logic [TIME_BITS-1:0] count_before;
  logic [    DEPTH-1:0] jump_q;
  logic                 jump_now;

  // Flag a count that does not follow the one before
  assign jump_now = count != count_before + TIME_BITS'(SAMPLES_PER_CYCLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_before <= COUNT_RESET;
      jump_q       <= '0;
    end else begin
      count_before <= count;
      jump_q       <= DEPTH'({jump_q, jump_now});
    end
  end

  // Bit k marks a jump k cycles ago
  assign seen = {jump_q, jump_now};

endmodule
