// Result buffer against its mutant, drain bank flop

module tbx_result_buf_bank_miter
  import tbx_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        drain_bank,
    input track_pair_t pair,
    input logic        read_start,
    input logic        read_bank,
    input frame_hdr_t  read_hdr
);

  typedef struct packed {
    logic drain_active;
    logic drain_done;
    logic drain_saturated;
    logic read_done;
    rec_t rec;
  } outputs_t;

  outputs_t gold_out;
  outputs_t gate_out;
  logic     started = 1'b0;
  logic     ram_inputs_equal;

  tbx_result_buf #(
      .CFG  (CFG_SMALL),
      .req_t(track_pair_t),
      .rsp_t(rec_t)
  ) gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .drain_bank     (drain_bank),
      .pair           (pair),
      .drain_active   (gold_out.drain_active),
      .drain_done     (gold_out.drain_done),
      .drain_saturated(gold_out.drain_saturated),
      .read_start     (read_start),
      .read_bank      (read_bank),
      .read_hdr       (read_hdr),
      .read_done      (gold_out.read_done),
      .rec            (gold_out.rec)
  );

  tbx_result_buf_gate #(
      .CFG  (CFG_SMALL),
      .req_t(track_pair_t),
      .rsp_t(rec_t)
  ) gate (
      .clk            (clk),
      .rst_n          (rst_n),
      .drain_bank     (drain_bank),
      .pair           (pair),
      .drain_active   (gate_out.drain_active),
      .drain_done     (gate_out.drain_done),
      .drain_saturated(gate_out.drain_saturated),
      .read_start     (read_start),
      .read_bank      (read_bank),
      .read_hdr       (read_hdr),
      .read_done      (gate_out.read_done),
      .rec            (gate_out.rec)
  );

  // Reset once at the start, then let reset come and go
  always_ff @(posedge clk) started <= 1'b1;

  // Compare the bank ports of both copies
  // The banks are left out, and the script drives the read data of the mutated copy's banks from
  // those of the other copy. Two copies of one RAM that start from the same contents and see the
  // same port values read the same data, so the tie holds while this comparison holds.
  assign ram_inputs_equal = gold.ram_en[0] == gate.ram_en[0] && gold.ram_en[1] == gate.ram_en[1]
      && gold.ram_we[0] == gate.ram_we[0] && gold.ram_we[1] == gate.ram_we[1]
      && gold.ram_addr[0] == gate.ram_addr[0] && gold.ram_addr[1] == gate.ram_addr[1]
      && gold.ram_wdata == gate.ram_wdata;

  // Start both copies in reset from the same state
  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (gold.drain_low == gate.drain_low);
      assume (gold.drain_high == gate.drain_high);
      assume (gold.hdr == gate.hdr);
      assume (gold.upper == gate.upper);
      assume (gold.rec_hdr == gate.rec_hdr);
      assume (gold.rec_result == gate.rec_result);
    end
  end

  // Compare every output out of reset
  always_comb begin
    if (started && rst_n) assert (gold_out == gate_out);
  end

  // Hold every register of both copies equal but the drain bank, which may differ only while no
  // pair is written, so that the comparison is inductive
  always_comb begin
    if (started) begin
      assert (ram_inputs_equal);
      assert (gold.drain_active == gate.drain_active);
      assert (gold.drain_bank_q == gate.drain_bank_q || !gold.drain_active);
      assert (gold.drain_first == gate.drain_first);
      assert (gold.drain_last == gate.drain_last);
      assert (gold.drain_low == gate.drain_low);
      assert (gold.drain_high == gate.drain_high);
      assert (gold.drain_addr == gate.drain_addr);
      assert (gold.drain_done == gate.drain_done);
      assert (gold.drain_saturated == gate.drain_saturated);
      assert (gold.read_active == gate.read_active);
      assert (gold.read_bank_q == gate.read_bank_q);
      assert (gold.read_tone == gate.read_tone);
      assert (gold.read_done == gate.read_done);
      assert (gold.hdr == gate.hdr);
      assert (gold.fetch_valid == gate.fetch_valid);
      assert (gold.fetch_bank == gate.fetch_bank);
      assert (gold.fetch_tone == gate.fetch_tone);
      assert (gold.upper == gate.upper);
      assert (gold.rec_valid == gate.rec_valid);
      assert (gold.rec_first == gate.rec_first);
      assert (gold.rec_last == gate.rec_last);
      assert (gold.rec_hdr == gate.rec_hdr);
      assert (gold.rec_result == gate.rec_result);
    end
  end

endmodule

// Bank RAM left out of the proof, with its read data driven by the script
module tbx_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 en,
    input  logic                 we,
    input  logic [ADDR_BITS-1:0] addr,
    input  logic [    WIDTH-1:0] wdata,
    output logic [    WIDTH-1:0] rdata
);
  logic [WIDTH-1:0] free_data;

  assign rdata = free_data;
endmodule
