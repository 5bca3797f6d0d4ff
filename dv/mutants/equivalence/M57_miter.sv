// Demodulator against its mutant

module tbx_demod_miter
  import tbx_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input tick_t       tick,
    input ref_sign_t [CFG_BUILD.tones-1:0] sign,
    input sideband_t   sideband,
    input anly_out_t   anly,
    input desc_push_t  desc_push,
    input time_flush_t flush,
    input logic        frame_take
);

  typedef struct packed {
    ref_sign_t [CFG_BUILD.tones-1:0] sign;
    sideband_t                       sideband;
  } refs_t;

  typedef struct packed {
    logic       frame_ready;
    rec_t       rec;
    logic       drop_event;
    logic       abort_event;
    logic       saturated_event;
  } outputs_t;

  refs_t    refs;
  outputs_t gold_out;
  outputs_t gate_out;
  logic     started = 1'b0;
  logic     inputs_equal;
  logic     history_equal = 1'b1;

  assign refs = '{sign: sign, sideband: sideband};

  tbx_demod #(
      .CFG   (CFG_BUILD),
      .refs_t(refs_t)
  ) gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .tick           (tick),
      .refs           (refs),
      .anly           (anly),
      .desc_push      (desc_push),
      .flush          (flush),
      .frame_ready    (gold_out.frame_ready),
      .frame_take     (frame_take),
      .rec            (gold_out.rec),
      .drop_event     (gold_out.drop_event),
      .abort_event    (gold_out.abort_event),
      .saturated_event(gold_out.saturated_event)
  );

  tbx_demod_gate #(
      .CFG   (CFG_BUILD),
      .refs_t(refs_t)
  ) gate (
      .clk            (clk),
      .rst_n          (rst_n),
      .tick           (tick),
      .refs           (refs),
      .anly           (anly),
      .desc_push      (desc_push),
      .flush          (flush),
      .frame_ready    (gate_out.frame_ready),
      .frame_take     (frame_take),
      .rec            (gate_out.rec),
      .drop_event     (gate_out.drop_event),
      .abort_event    (gate_out.abort_event),
      .saturated_event(gate_out.saturated_event)
  );

  // Reset once at the start, then let reset come and go
  always_ff @(posedge clk) started <= 1'b1;

  // Start both copies from the same frame headers, which have no reset
  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (gold.bank_hdr[0] == gate.bank_hdr[0]);
      assume (gold.bank_hdr[1] == gate.bank_hdr[1]);
    end
  end

  // Compare the inputs of the replaced units in both copies
  assign inputs_equal = ((gold.step && gold.ends) || gold.discard_now)
          == ((gate.step && gate.ends) || gate.discard_now)
      && gold.cmd_accumulate == gate.cmd_accumulate
      && gold.finish_step == gate.finish_step
      && gold.marker == gate.marker
      && gold.drain_active == gate.drain_active
      && gold.fill_bank == gate.fill_bank
      && gold.drain_low == gate.drain_low
      && gold.drain_high == gate.drain_high
      && gold.take == gate.take
      && gold.wait_bank == gate.wait_bank
      && gold.bank_hdr[gold.wait_bank] == gate.bank_hdr[gate.wait_bank];

  always_ff @(posedge clk) history_equal <= history_equal && inputs_equal;

  // Give both copies the same unit outputs while the unit inputs have matched
  // Every output of the three units comes from a flop, and the two copies start from the same
  // state, so inputs that matched up to the cycle before give matching outputs.
  always_comb begin
    if (history_equal) begin
      assume (gold.desc_head == gate.desc_head);
      assume (gold.next_first == gate.next_first);
      assume (gold.desc_count == gate.desc_count);
      assume (gold.drain_low == gate.drain_low);
      assume (gold.drain_high == gate.drain_high);
      assume (gold.drain_active == gate.drain_active);
      assume (gold.drain_done == gate.drain_done);
      assume (gold.drain_saturated == gate.drain_saturated);
      assume (gold.read_done == gate.read_done);
      assume (gold_out.rec == gate_out.rec);
    end
  end

  // Compare every output out of reset
  always_comb begin
    if (started && rst_n) assert (gold_out == gate_out);
  end

  // Hold every register of both copies equal but the drained bit, which may differ only while
  // no window is pending, so that the comparison is inductive
  always_comb begin
    if (started) begin
      assert (history_equal);
      assert (inputs_equal);
      assert (gold.discard_left == gate.discard_left);
      assert (gold.cmd_accumulate == gate.cmd_accumulate);
      assert (gold.abort_event == gate.abort_event);
      assert (gold.win_open == gate.win_open);
      assert (gold.win_overrange == gate.win_overrange);
      assert (gold.win_clip == gate.win_clip);
      assert (gold.clip_age == gate.clip_age);
      assert (gold.seq == gate.seq);
      assert (gold.close_left == gate.close_left);
      assert (gold.close_overrange == gate.close_overrange);
      assert (gold.close_clip == gate.close_clip);
      assert (gold.close_reconfig == gate.close_reconfig);
      assert (gold.bank_state[0] == gate.bank_state[0]);
      assert (gold.bank_state[1] == gate.bank_state[1]);
      assert (gold.bank_hdr[0] == gate.bank_hdr[0]);
      assert (gold.bank_hdr[1] == gate.bank_hdr[1]);
      assert (gold.pend_active == gate.pend_active);
      assert (gold.pend_bank == gate.pend_bank);
      assert (gold.pend_drained == gate.pend_drained || !gold.pend_active);
      assert (gold.pend_flagged == gate.pend_flagged);
      assert (gold.drop_event == gate.drop_event);
      assert (gold.saturated_event == gate.saturated_event);
    end
  end

endmodule

// Descriptor FIFO, accumulators and result buffer, with outputs left to the solver

module tbx_desc_fifo
  import tbx_pkg::*;
#(
    parameter cfg_t CFG   = CFG_PRODUCT,
    parameter type  req_t = desc_push_t,
    parameter type  rsp_t = desc_t
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  req_t                                  push,
    input  logic                                  pop,
    output rsp_t                                  head,
    output logic                                  next_first,
    output logic [$clog2(CFG.desc_depth + 1)-1:0] count
);
  wire rsp_t                                  free_head;
  wire                                        free_next_first;
  wire [$clog2(CFG.desc_depth + 1)-1:0]       free_count;

  assign head       = free_head;
  assign next_first = free_next_first;
  assign count      = free_count;
endmodule

module tbx_demod_acc
  import tbx_pkg::*;
#(
    parameter cfg_t CFG   = CFG_PRODUCT,
    parameter type  req_t = chan_word_t,
    parameter type  rsp_t = logic
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      load_terms,
    input  req_t                      chan,
    input  ref_sign_t [CFG.tones-1:0] sign,
    input  logic                      cmd_clear,
    input  logic                      cmd_accumulate,
    input  logic                      cmd_dump,
    input  logic                      drain_shift,
    output rsp_t                      drain_low,
    output rsp_t                      drain_high
);
  wire rsp_t free_low;
  wire rsp_t free_high;

  assign drain_low  = free_low;
  assign drain_high = free_high;
endmodule

module tbx_result_buf
  import tbx_pkg::*;
#(
    parameter cfg_t CFG   = CFG_PRODUCT,
    parameter type  req_t = logic,
    parameter type  rsp_t = rec_t
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       drain_start,
    input  logic       drain_bank,
    input  req_t       drain_low,
    input  req_t       drain_high,
    output logic       drain_active,
    output logic       drain_done,
    output logic       drain_saturated,
    input  logic       read_start,
    input  logic       read_bank,
    input  frame_hdr_t read_hdr,
    output logic       read_done,
    output rsp_t       rec
);
  wire       free_active;
  wire       free_done;
  wire       free_saturated;
  wire       free_read_done;
  wire rsp_t free_rec;

  assign drain_active    = free_active;
  assign drain_done      = free_done;
  assign drain_saturated = free_saturated;
  assign read_done       = free_read_done;
  assign rec             = free_rec;
endmodule
