// Cycle watchdog of a unit testbench

module tb_watchdog #(
    parameter string       BENCH  = "tb",
    parameter int unsigned CYCLES = 100_000
) (
    input     logic        clk,
    // State of the run, printed when the watchdog expires
    input var string       detail,
    output    int unsigned cycle
);

  // Count clock edges and stop a hung run
  initial begin
    cycle = 0;
    while (cycle < CYCLES) begin
      @(posedge clk);
      cycle++;
    end
    $display("ERROR %s: watchdog expired after %0d cycles%s", BENCH, cycle, detail);
    $fatal(1, "%s: watchdog", BENCH);
  end

endmodule
