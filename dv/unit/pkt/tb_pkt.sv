// Output path unit testbench

module tb_pkt;

  import tbx_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 800_000;

  logic clk;
  logic small_done;
  logic product_done;
  int unsigned cycle;

  // Run both builds side by side on one clock
  tb_pkt_env #(
      .CFG (CFG_SMALL),
      .SEED(32'h1234_5678)
  ) u_small (
      .clk (clk),
      .done(small_done)
  );

  tb_pkt_env #(
      .CFG (CFG_PRODUCT),
      .SEED(32'h9E37_79B9)
  ) u_product (
      .clk (clk),
      .done(product_done)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Stop a hung run
  tb_watchdog #(
      .BENCH ("tb_pkt"),
      .CYCLES(WATCHDOG_CYCLES)
  ) u_watchdog (
      .clk   (clk),
      .detail(""),
      .cycle (cycle)
  );

  initial begin
    $display("tb_pkt: start");
    wait (small_done === 1'b1 && product_done === 1'b1);
    $display("tb_pkt: both builds done after %0d cycles", cycle);
    $display("PASS tb_pkt");
    $finish;
  end

endmodule
