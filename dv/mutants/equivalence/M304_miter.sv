// Event store against its mutant, coincidence history of 512 windows

module tbx_event_history_miter
  import tbx_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           drain_start,
    input frame_hdr_t     drain_hdr,
    input capture_cfg_t   cfg,
    input event_pair_t    event_pair,
    input logic           event_take
);

  localparam cfg_t CFG = CFG_SMALL;
  localparam int unsigned BANKS = 3;
  localparam int unsigned HALVES = 2;
  localparam int unsigned HALF_DEPTH = CFG.event_max / HALVES;
  localparam int unsigned GOLD_MARKS = 256;
  localparam int unsigned AGE_LIMIT = 255;

  typedef struct packed {
    logic                event_ready;
    logic [SEQ_BITS-1:0] event_seq;
    event_stream_t       stream;
    event_status_t       status;
  } outputs_t;

  outputs_t gold_out;
  outputs_t gate_out;
  logic     started = 1'b0;

  tbx_event #(
      .CFG(CFG)
  ) gold (
      .clk        (clk),
      .rst_n      (rst_n),
      .drain_start(drain_start),
      .drain_hdr  (drain_hdr),
      .cfg        (cfg),
      .event_pair (event_pair),
      .event_ready(gold_out.event_ready),
      .event_seq  (gold_out.event_seq),
      .event_take (event_take),
      .stream     (gold_out.stream),
      .status     (gold_out.status)
  );

  tbx_event_gate #(
      .CFG(CFG)
  ) gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .drain_start(drain_start),
      .drain_hdr  (drain_hdr),
      .cfg        (cfg),
      .event_pair (event_pair),
      .event_ready(gate_out.event_ready),
      .event_seq  (gate_out.event_seq),
      .event_take (event_take),
      .stream     (gate_out.stream),
      .status     (gate_out.status)
  );

  always_ff @(posedge clk) started <= 1'b1;

  // Follow the drains since reset: the last sequence number and the pairs of the open drain
  logic                drained_q;
  logic [SEQ_BITS-1:0] last_seq_q;
  logic                pairs_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_q    <= 1'b0;
      last_seq_q   <= '0;
      pairs_done_q <= 1'b0;
    end else begin
      if (drain_start) begin
        drained_q    <= 1'b1;
        last_seq_q   <= drain_hdr.seq;
        pairs_done_q <= 1'b0;
      end else if (event_pair.valid && event_pair.last) begin
        pairs_done_q <= 1'b1;
      end
    end
  end

  // Note whether a drain ever loaded the window registers, which reset leaves alone
  logic loaded_q = 1'b0;

  always_ff @(posedge clk) begin
    if (drain_start) begin
      loaded_q <= 1'b1;
    end
  end

  // Drive the store as the capture unit and the drain schedule do
  // Completed windows are numbered one after another, every drain sends its pairs from first to
  // last inside its span, and its header counts settle before the next drain starts. The
  // capture unit ends every pulse within 255 records of its trigger, so every event of window S
  // has a trigger window at most 255 windows back.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (drain_start && drained_q) begin
      assume (drain_hdr.seq == last_seq_q + 1'b1);
      assume (gold.window_closed_q);
    end
    if (event_pair.valid) begin
      assume (gold.draining_q && !pairs_done_q && !drain_start);
    end
    if (gold.window_on_q && gold.low_valid_q) begin
      assume (gold.low_age <= 16'(AGE_LIMIT));
    end
    if (gold.window_on_q && gold.high_valid_q) begin
      assume (gold.high_age <= 16'(AGE_LIMIT));
    end
  end

  // Compare every register but the history and the previous slot
  // The stored event in the write register may differ in its coincident bit while it is not
  // written, because the high event is loaded there whether or not it is valid.
  logic [BANKS-1:0] bank_same;
  logic [BANKS-1:0][HALVES-1:0] ram_same;
  logic [HALVES-1:0] write_same;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_same[b] = gold.bank_state_q[b] == gate.bank_state_q[b]
        && gold.older_q[b] == gate.older_q[b]
        && gold.bank_hdr_q[b] == gate.bank_hdr_q[b]
        && gold.bank_stored_q[b] == gate.bank_stored_q[b]
        && gold.bank_veto_q[b] == gate.bank_veto_q[b]
        && gold.bank_previous_q[b] == gate.bank_previous_q[b];

    for (genvar h = 0; h < HALVES; h++) begin : g_half
      logic [HALF_DEPTH-1:0] word_same;

      for (genvar i = 0; i < HALF_DEPTH; i++) begin : g_word
        assign word_same[i] = gold.g_bank[b].g_half[h].u_ram.g_flops.mem[i]
            == gate.g_bank[b].g_half[h].u_ram.g_flops.mem[i];
      end

      assign ram_same[b][h] = (&word_same)
          && gold.g_bank[b].g_half[h].u_ram.rdata == gate.g_bank[b].g_half[h].u_ram.rdata;
    end
  end

  for (genvar h = 0; h < HALVES; h++) begin : g_write
    assign write_same[h] = gold.write_enable_q[h] == gate.write_enable_q[h]
        && gold.write_addr_q[h] == gate.write_addr_q[h]
        && gold.write_data_q[h].previous == gate.write_data_q[h].previous
        && gold.write_data_q[h].event_data == gate.write_data_q[h].event_data
        && (gold.write_data_q[h].coincident == gate.write_data_q[h].coincident
            || !gold.write_enable_q[h]);
  end

  logic regs_same;

  assign regs_same = (&bank_same) && (&ram_same) && (&write_same)
      && gold.window_on_q == gate.window_on_q
      && gold.window_frame_q == gate.window_frame_q
      && gold.window_veto_q == gate.window_veto_q
      && gold.window_bank_q == gate.window_bank_q
      && gold.window_limit_q == gate.window_limit_q
      && gold.window_seq_q == gate.window_seq_q
      && gold.draining_q == gate.draining_q
      && gold.drain_cycle_q == gate.drain_cycle_q
      && gold.pair_valid_q == gate.pair_valid_q
      && gold.pair_first_q == gate.pair_first_q
      && gold.pair_last_q == gate.pair_last_q
      && gold.pair_triggers_q == gate.pair_triggers_q
      && gold.low_valid_q == gate.low_valid_q
      && gold.high_valid_q == gate.high_valid_q
      && gold.low_q == gate.low_q
      && gold.high_q == gate.high_q
      && gold.total_q == gate.total_q
      && gold.stored_q == gate.stored_q
      && gold.lost_q == gate.lost_q
      && gold.final_coincident_q == gate.final_coincident_q
      && gold.previous_count_q == gate.previous_count_q
      && gold.triggers_q == gate.triggers_q
      && gold.history_q == gate.history_q
      && gold.triggers_back_q == gate.triggers_back_q
      && gold.triggers_back2_q == gate.triggers_back2_q
      && gold.close_q == gate.close_q
      && gold.sum_back_q == gate.sum_back_q
      && gold.sum_ahead_q == gate.sum_ahead_q
      && gold.marked_q == gate.marked_q
      && gold.vetoed_q == gate.vetoed_q
      && gold.window_closed_q == gate.window_closed_q
      && gold.read_bank_q == gate.read_bank_q
      && gold.walk_valid_q == gate.walk_valid_q
      && gold.walk_index_q == gate.walk_index_q
      && gold.walk_left_q == gate.walk_left_q
      && gold.fetch_valid_q == gate.fetch_valid_q
      && gold.fetch_half_q == gate.fetch_half_q
      && gold.fetch_end_q == gate.fetch_end_q
      && gold.word_valid_q == gate.word_valid_q
      && gold.word_end_q == gate.word_end_q
      && gold.word_q == gate.word_q
      && gold.flush_q == gate.flush_q
      && gold.head_held_q == gate.head_held_q
      && gold.hold_valid_q == gate.hold_valid_q
      && gold.hold_beat_q == gate.hold_beat_q
      && gold.out_valid_q == gate.out_valid_q
      && gold.out_head_q == gate.out_head_q
      && gold.out_last_q == gate.out_last_q
      && gold.out_hdr_q == gate.out_hdr_q
      && gold.out_beat_q == gate.out_beat_q
      && gold.vetoed_now_q == gate.vetoed_now_q
      && gold.lost_now_q == gate.lost_now_q
      && gold.coincident_now_q == gate.coincident_now_q
      && gold.drop_now_q == gate.drop_now_q;

  // Relate the two histories by the age of each slot of the design's 256
  // Slot j holds the mark of the window w - a, a = (w - j) mod 256, in the design and in slot
  // (w - a) mod 512 of the mutant. Ages 2 to 255 are final. Age 1 is final once the window has
  // closed, and before the first close since reset no mark has been written.
  logic [EVENT_SEQ_BITS-1:0] window;
  logic [GOLD_MARKS-1:0] slot_same;

  assign window = gold.window_seq_q;

  // The low 8 bits of the mutant's slot are j, so only its top bit is computed.
  for (genvar j = 0; j < GOLD_MARKS; j++) begin : g_slot
    logic [7:0] age;
    logic [8:0] gate_slot;
    logic       gate_mark;

    assign age = window[7:0] - 8'(j);
    assign gate_slot = window[8:0] - {1'b0, age};
    assign gate_mark = gate_slot[8] ? gate.mark_q[GOLD_MARKS+j] : gate.mark_q[j];
    assign slot_same[j] = (age == 8'd0)
        || ((age == 8'd1) && !gold.close_q[3] && !gold.window_closed_q)
        || (gold.mark_q[j] == gate_mark);
  end

  always_comb begin
    if (!started) begin
      assume (regs_same);
    end
    assert (regs_same);
    if (!gold.history_q) begin
      assert (gold.mark_q == '0);
      assert (gate.mark_q == '0);
    end
    if (loaded_q) begin
      assert (gold.previous_slot_q == 8'(gold.window_seq_q - 1'b1));
      assert (gate.previous_slot_q == 9'(gate.window_seq_q - 1'b1));
    end
    if (!drained_q) begin
      assert (!gold.history_q && !gold.draining_q && !gold.pair_valid_q && (gold.close_q == '0)
          && !gold.window_closed_q);
    end
    if (gold.window_closed_q || (gold.close_q != '0) || gold.pair_last_q) begin
      assert (pairs_done_q);
    end
    assert ((gold.close_q & (gold.close_q - 1'b1)) == '0);
    if (gold.window_closed_q) begin
      assert ((gold.close_q == '0) && !gold.pair_valid_q);
    end
    if (gold.close_q != '0) begin
      assert (!gold.pair_valid_q && !gold.window_closed_q);
    end
    if (gold.pair_last_q) begin
      assert ((gold.close_q == '0) && !gold.window_closed_q);
    end
    if (drained_q) begin
      assert (loaded_q);
      assert (gold.window_seq_q == last_seq_q[EVENT_SEQ_BITS-1:0]);
      assert (&slot_same);
    end
    if (started && rst_n) begin
      assert (gold_out == gate_out);
    end
  end

endmodule
