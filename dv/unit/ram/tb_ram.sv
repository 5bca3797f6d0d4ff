// RAM wrapper unit testbench

`timescale 1ns / 1ps

module tb_ram_env #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 8,
    parameter logic [31:0] SEED  = 32'h1
) (
    input  logic                 clk,
    input  logic                 start,
    input  logic [31:0]          seed_mix,
    output logic                 done,
    output int unsigned          checks
);

  localparam int unsigned ADDR_BITS = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int unsigned CHUNKS = (WIDTH + 31) / 32;
  localparam int unsigned MIXED_OPS = 4 * DEPTH + 64;

  typedef logic [WIDTH-1:0] word_t;

  logic                 en;
  logic                 we;
  logic [ADDR_BITS-1:0] addr;
  word_t                wdata;
  word_t                rdata;

  word_t                model        [DEPTH];
  int unsigned          order        [DEPTH];
  logic [31:0]          rng;
  string                label;

  // Hold the word of the last read
  logic                 held_valid;
  word_t                held_word;
  int unsigned          held_addr;

  tbx_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [31:0] next_random();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return next_random() % limit;
  endfunction

  function automatic word_t random_word();
    logic [CHUNKS*32-1:0] wide;
    for (int unsigned i = 0; i < CHUNKS; i++) wide[i*32+:32] = next_random();
    return wide[WIDTH-1:0];
  endfunction

  // Shuffle every address into a new order
  function automatic void shuffle();
    for (int unsigned i = 0; i < DEPTH; i++) order[i] = i;
    for (int unsigned i = DEPTH; i > 1; i--) begin
      int unsigned j = below(i);
      int unsigned swap = order[i-1];
      order[i-1] = order[j];
      order[j]   = swap;
    end
  endfunction

  // Check the word of the last read, then drive the next cycle
  task automatic step(input logic next_en, input logic next_we, input int unsigned next_addr,
                      input word_t next_wdata);
    @(negedge clk);
    if (held_valid) begin
      checks++;
      if (rdata !== held_word) begin
        $display("ERROR tb_ram %s: address %0d expected %h seen %h", label, held_addr, held_word,
                 rdata);
        $fatal(1, "tb_ram %s: read data mismatch", label);
      end
    end

    en    = next_en;
    we    = next_we;
    addr  = ADDR_BITS'(next_addr);
    wdata = next_wdata;
  endtask

  // Track what rdata must show after the cycle just driven
  task automatic commit();
    if (en && we) begin
      model[addr] = wdata;
      held_valid  = 1'b0;
    end else if (en) begin
      held_valid = 1'b1;
      held_word  = model[addr];
      held_addr  = 32'(addr);
    end
  endtask

  task automatic write(input int unsigned address, input word_t data);
    step(1'b1, 1'b1, address, data);
    commit();
  endtask

  task automatic read(input int unsigned address);
    step(1'b1, 1'b0, address, random_word());
    commit();
  endtask

  // Leave the RAM disabled with random values on its other inputs
  task automatic idle(input int unsigned cycles);
    repeat (cycles) begin
      step(1'b0, below(2) == 1, below(DEPTH), random_word());
      commit();
    end
  endtask

  initial begin
    en         = 1'b0;
    we         = 1'b0;
    addr       = '0;
    wdata      = '0;
    done       = 1'b0;
    checks     = 0;
    held_valid = 1'b0;
    held_word  = '0;
    held_addr  = 0;
    label      = $sformatf("%0dx%0d", DEPTH, WIDTH);

    wait (start === 1'b1);
    rng = SEED ^ seed_mix;
    if (rng == 0) rng = 32'h9e37_79b9;
    $display("tb_ram %s: start, seed %h", label, rng);

    // Write every address once in random order
    shuffle();
    for (int unsigned i = 0; i < DEPTH; i++) begin
      write(order[i], random_word());
      if (below(4) == 0) idle(1 + below(2));
    end
    $display("tb_ram %s: %0d addresses written", label, DEPTH);

    // Read every address back in another order, holding some words
    shuffle();
    for (int unsigned i = 0; i < DEPTH; i++) begin
      read(order[i]);
      if (below(3) == 0) idle(1 + below(4));
    end
    idle(1);
    $display("tb_ram %s: %0d addresses read back, %0d checks", label, DEPTH, checks);
    if (checks < DEPTH) $fatal(1, "tb_ram %s: only %0d checks for %0d reads", label, checks, DEPTH);

    // Mix writes, reads and idle cycles, with reads right after writes
    for (int unsigned i = 0; i < MIXED_OPS; i++) begin
      automatic int unsigned address = below(DEPTH);
      case (below(6))
        0, 1: write(address, random_word());
        2, 3: read(address);
        4: begin
          write(address, random_word());
          read(address);
        end
        default: idle(1 + below(3));
      endcase
    end
    idle(1);
    $display("tb_ram %s: %0d mixed operations done, %0d checks", label, MIXED_OPS, checks);

    // Read every address again after the mixed writes
    for (int unsigned i = 0; i < DEPTH; i++) read(i);
    idle(3);
    $display("tb_ram %s: done, %0d checks", label, checks);
    done = 1'b1;
  end

endmodule

module tb_ram;

  localparam realtime CLOCK_PERIOD = 2.222ns;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned SETS = 17;

  logic                     clk;
  logic [SETS:0]            ready;
  int unsigned              checks[SETS];
  logic [31:0]              seed_mix;
  int unsigned              cycle;

  assign ready[0] = 1'b1;

  // Run one parameter set after another
  tb_ram_env #(.DEPTH(64), .WIDTH(36), .SEED(32'h6a09_e667)) u_small_flops (
      .clk(clk), .start(ready[0]), .seed_mix(seed_mix), .done(ready[1]), .checks(checks[0]));

  tb_ram_env #(.DEPTH(256), .WIDTH(132), .SEED(32'hbb67_ae85)) u_small_256x128 (
      .clk(clk), .start(ready[1]), .seed_mix(seed_mix), .done(ready[2]), .checks(checks[1]));

  tb_ram_env #(.DEPTH(32), .WIDTH(130), .SEED(32'h3c6e_f372)) u_small_32x46_narrow (
      .clk(clk), .start(ready[2]), .seed_mix(seed_mix), .done(ready[3]), .checks(checks[2]));

  tb_ram_env #(.DEPTH(32), .WIDTH(222), .SEED(32'ha54f_f53a)) u_small_32x46_wide (
      .clk(clk), .start(ready[3]), .seed_mix(seed_mix), .done(ready[4]), .checks(checks[3]));

  tb_ram_env #(.DEPTH(13), .WIDTH(128), .SEED(32'h510e_527f)) u_small_13 (
      .clk(clk), .start(ready[4]), .seed_mix(seed_mix), .done(ready[5]), .checks(checks[4]));

  tb_ram_env #(.DEPTH(1024), .WIDTH(36), .SEED(32'h9b05_688c)) u_product_2048x39 (
      .clk(clk), .start(ready[5]), .seed_mix(seed_mix), .done(ready[6]), .checks(checks[5]));

  tb_ram_env #(.DEPTH(256), .WIDTH(2052), .SEED(32'h1f83_d9ab)) u_product_256x256 (
      .clk(clk), .start(ready[6]), .seed_mix(seed_mix), .done(ready[7]), .checks(checks[6]));

  tb_ram_env #(.DEPTH(512), .WIDTH(130), .SEED(32'h5be0_cd19)) u_product_512x130 (
      .clk(clk), .start(ready[7]), .seed_mix(seed_mix), .done(ready[8]), .checks(checks[7]));

  tb_ram_env #(.DEPTH(512), .WIDTH(222), .SEED(32'hcbbb_9d5d)) u_product_512x222 (
      .clk(clk), .start(ready[8]), .seed_mix(seed_mix), .done(ready[9]), .checks(checks[8]));

  tb_ram_env #(.DEPTH(193), .WIDTH(128), .SEED(32'h629a_292a)) u_product_193 (
      .clk(clk), .start(ready[9]), .seed_mix(seed_mix), .done(ready[10]), .checks(checks[9]));

  // Reach the 64x256 shape, and the flops at odd sizes
  tb_ram_env #(.DEPTH(64), .WIDTH(300), .SEED(32'h9159_015a)) u_extra_64x256 (
      .clk(clk), .start(ready[10]), .seed_mix(seed_mix), .done(ready[11]), .checks(checks[10]));

  tb_ram_env #(.DEPTH(40), .WIDTH(120), .SEED(32'h152f_ecd8)) u_extra_64x256_partial (
      .clk(clk), .start(ready[11]), .seed_mix(seed_mix), .done(ready[12]), .checks(checks[11]));

  tb_ram_env #(.DEPTH(23), .WIDTH(45), .SEED(32'h6733_2667)) u_extra_flops_odd (
      .clk(clk), .start(ready[12]), .seed_mix(seed_mix), .done(ready[13]), .checks(checks[12]));

  tb_ram_env #(.DEPTH(1), .WIDTH(9), .SEED(32'h8eb4_4a87)) u_extra_flops_single (
      .clk(clk), .start(ready[13]), .seed_mix(seed_mix), .done(ready[14]), .checks(checks[13]));

  // Straddle the flop limit, and split a 2048x39 word over two columns
  tb_ram_env #(.DEPTH(91), .WIDTH(45), .SEED(32'hdb0c_2e0d)) u_extra_flops_limit (
      .clk(clk), .start(ready[14]), .seed_mix(seed_mix), .done(ready[15]), .checks(checks[14]));

  tb_ram_env #(.DEPTH(100), .WIDTH(41), .SEED(32'h71c3_74ae)) u_extra_256x128_limit (
      .clk(clk), .start(ready[15]), .seed_mix(seed_mix), .done(ready[16]), .checks(checks[15]));

  tb_ram_env #(.DEPTH(130), .WIDTH(40), .SEED(32'h2b8f_0c5d)) u_extra_2048x39_columns (
      .clk(clk), .start(ready[16]), .seed_mix(seed_mix), .done(ready[17]), .checks(checks[16]));

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // Stop a hung run
  initial begin
    cycle = 0;
    while (cycle < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycle++;
    end
    $display("ERROR tb_ram: watchdog expired after %0d cycles, %0d of %0d sets done", cycle,
             $countones(ready) - 1, SETS);
    $fatal(1, "tb_ram: watchdog");
  end

  initial begin
    int unsigned total;
    if (!$value$plusargs("seed=%d", seed_mix)) seed_mix = 0;
    $display("tb_ram: start, %0d parameter sets, seed %0d", SETS, seed_mix);
    wait (ready[SETS] === 1'b1);
    total = 0;
    foreach (checks[i]) total += checks[i];
    $display("tb_ram: %0d sets done after %0d cycles, %0d words checked", SETS, cycle, total);
    $display("PASS tb_ram");
    $finish;
  end

endmodule
