// Register and time base unit testbench

`timescale 1ns / 1ps

module tb_regs;

  import tbx_pkg::*;

  localparam realtime CLOCK_PERIOD = 2.222ns;
  localparam int unsigned WATCHDOG_CYCLES = 600_000;

  logic clk;
  logic small_done;
  logic product_done;
  int unsigned cycle;

  // Run both builds side by side on one clock
  tb_regs_env #(
      .CFG (CFG_SMALL),
      .SEED(32'h2718_2818)
  ) u_small (
      .clk (clk),
      .done(small_done)
  );

  tb_regs_env #(
      .CFG (CFG_PRODUCT),
      .SEED(32'h3141_5926)
  ) u_product (
      .clk (clk),
      .done(product_done)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // Stop a hung run
  tb_watchdog #(
      .BENCH ("tb_regs"),
      .CYCLES(WATCHDOG_CYCLES)
  ) u_watchdog (
      .clk   (clk),
      .detail(""),
      .cycle (cycle)
  );

  initial begin
    $display("tb_regs: start");
    wait (small_done === 1'b1 && product_done === 1'b1);
    $display("tb_regs: both builds done after %0d cycles", cycle);
    $display("PASS tb_regs");
    $finish;
  end

endmodule
