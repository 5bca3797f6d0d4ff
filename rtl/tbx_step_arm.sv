// Step arming by window starts

module tbx_step_arm
  import tbx_pkg::*;
#(
    parameter int unsigned COUNT_BITS = SWEEP_BITS
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  go,
    input  logic                  landed,
    input  logic                  win_start,
    input  logic                  staged,
    input  logic [COUNT_BITS-1:0] windows,
    output logic                  armed,
    output logic                  waiting,
    output logic                  overdue
);

  logic                  first_step;
  logic [COUNT_BITS-1:0] starts;
  logic                  counted;

  // Wait for K - 1 starts after each landing, except for the first step
  assign counted = (32'(starts) + 32'd1 >= 32'(windows));
  assign armed   = staged && (first_step || counted);
  assign waiting = !first_step && !counted;
  assign overdue = !first_step && starts >= windows;

  // Count starts from each landing
  // The landing start itself is not counted, and the count stops at its largest value.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_step <= 1'b0;
      starts     <= '0;
    end else if (go) begin
      first_step <= 1'b1;
      starts     <= '0;
    end else if (landed) begin
      first_step <= 1'b0;
      starts     <= '0;
    end else if (win_start && starts != '1) begin
      starts <= starts + 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Keep the reset off the sampled signals
  logic checks_off;
  assign checks_off = !rst_n;

  a_windows_legal :
  assert property (@(posedge clk) disable iff (checks_off) windows != '0)
  else $error("tbx_step_arm: window count of zero");

  a_landed_staged :
  assert property (@(posedge clk) disable iff (checks_off) landed |-> staged)
  else $error("tbx_step_arm: step landed before its pass completed");
`endif

endmodule
