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

  // Parameter sets: those the two builds instantiate, then the 64x256 shape, the flops at odd
  // sizes, both sides of the flop limit, and a 2048x39 word split over two columns
  localparam int unsigned DEPTHS[SETS] = '{64, 256, 32, 32, 13, 1024, 256, 512, 512, 193,
                                           64, 40, 23, 1, 91, 100, 130};
  localparam int unsigned WIDTHS[SETS] = '{36, 132, 130, 222, 128, 36, 2052, 130, 222, 128,
                                           300, 120, 45, 9, 45, 41, 40};
  localparam logic [31:0] SEEDS[SETS] = '{
      32'h6a09_e667, 32'hbb67_ae85, 32'h3c6e_f372, 32'ha54f_f53a, 32'h510e_527f, 32'h9b05_688c,
      32'h1f83_d9ab, 32'h5be0_cd19, 32'hcbbb_9d5d, 32'h629a_292a, 32'h9159_015a, 32'h152f_ecd8,
      32'h6733_2667, 32'h8eb4_4a87, 32'hdb0c_2e0d, 32'h71c3_74ae, 32'h2b8f_0c5d
  };

  // Run one parameter set after another
  for (genvar index = 0; index < SETS; index++) begin : g_set
    tb_ram_env #(
        .DEPTH(DEPTHS[index]),
        .WIDTH(WIDTHS[index]),
        .SEED (SEEDS[index])
    ) u_env (
        .clk     (clk),
        .start   (ready[index]),
        .seed_mix(seed_mix),
        .done    (ready[index+1]),
        .checks  (checks[index])
    );
  end

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // Stop a hung run
  tb_watchdog #(
      .BENCH ("tb_ram"),
      .CYCLES(WATCHDOG_CYCLES)
  ) u_watchdog (
      .clk   (clk),
      .detail($sformatf(", %0d of %0d sets done", $countones(ready) - 1, SETS)),
      .cycle (cycle)
  );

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
