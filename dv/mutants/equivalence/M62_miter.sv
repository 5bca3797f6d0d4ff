// Frame builder against its mutant

module tbx_pkt_miter
  import tbx_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  ready_next,
    input rec_t  rec,
    input logic  tready
);

  localparam int unsigned PLAIN_BEATS = frame_beats(CFG_BUILD.tones);
  localparam int unsigned TRACKED_BEATS = frame_beats_tracked(CFG_BUILD.tones);
  localparam int unsigned FRAME_BEATS = (TRACKED_BEATS > PLAIN_BEATS) ? TRACKED_BEATS : PLAIN_BEATS;
  localparam int unsigned BANKS = 3;
  localparam int unsigned BANK_ROWS = FRAME_BEATS / BANKS;
  localparam int unsigned RAM_ROWS = BANK_ROWS - 1;
  localparam int unsigned QUEUE_DEPTH = 3;

  logic  frame_ready;
  logic  started = 1'b0;
  logic  gold_take;
  logic  gate_take;
  axis_t gold_axis;
  axis_t gate_axis;
  logic  gold_event;
  logic  gate_event;
  logic  [BANKS-1:0] rows_equal;

  // Drive frame_ready from a flop on the same reset, as tbx_demod does from its bank states. Any
  // sequence of values is possible, but it is low in reset and in the first cycle after.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_ready <= 1'b0;
    end else begin
      frame_ready <= ready_next;
    end
  end

  tbx_pkt #(
      .CFG(CFG_BUILD)
  ) gold (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_ready(frame_ready),
      .frame_take (gold_take),
      .rec        (rec),
      .axis       (gold_axis),
      .tready     (tready),
      .frame_event(gold_event)
  );

  tbx_pkt_gate #(
      .CFG(CFG_BUILD)
  ) gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_ready(frame_ready),
      .frame_take (gate_take),
      .rec        (rec),
      .axis       (gate_axis),
      .tready     (tready),
      .frame_event(gate_event)
  );

  // Start in reset, then let reset come and go
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Compare every output, in reset too
  always_comb begin
    if (started) begin
      assert (gold_take == gate_take);
      assert (gold_axis == gate_axis);
      assert (gold_event == gate_event);
    end
  end

  // Compare the frame store row by row
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    always_comb begin
      rows_equal[bank] = gold.g_bank[bank].u_ram.rdata == gate.g_bank[bank].u_ram.rdata;
      rows_equal[bank] = rows_equal[bank] && (gold.top_row_q[bank] == gate.top_row_q[bank]);
      for (int row = 0; row < RAM_ROWS; row++) begin
        rows_equal[bank] = rows_equal[bank] && (gold.g_bank[bank].u_ram.g_flops.mem[row]
            == gate.g_bank[bank].u_ram.g_flops.mem[row]);
      end
    end
  end

  // Start both copies from one state, then hold every register equal but the take flag, which
  // may differ only while frame_ready is low, so that the comparison is inductive
  always_comb begin
    if (!started) begin
      assume (gold.rec_q == gate.rec_q);
      assume (gold.record_q == gate.record_q);
      assume (gold.partial_q == gate.partial_q);
      assume (gold.wr_data_q == gate.wr_data_q);
      assume (gold.crc_part_q == gate.crc_part_q);
      assume (gold.crc_state_q == gate.crc_state_q);
      assume (gold.trailer_crc_q == gate.trailer_crc_q);
      assume (gold.out_data_q == gate.out_data_q);
      assume (rows_equal == '1);
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        assume (gold.queue_data_q[entry] == gate.queue_data_q[entry]);
        assume (gold.queue_last_q[entry] == gate.queue_last_q[entry]);
      end
    end else begin
      assert (gold.take_allowed_q == gate.take_allowed_q || !frame_ready);
      assert (gold.rec_q == gate.rec_q);
      assert (gold.record_q == gate.record_q);
      assert (gold.rec_valid_q == gate.rec_valid_q);
      assert (gold.rec_first_q == gate.rec_first_q);
      assert (gold.rec_last_q == gate.rec_last_q);
      assert (gold.fill_q == gate.fill_q);
      assert (gold.partial_q == gate.partial_q);
      assert (gold.wr_valid_q == gate.wr_valid_q);
      assert (gold.wr_data_q == gate.wr_data_q);
      assert (gold.wr_head_q == gate.wr_head_q);
      assert (gold.wr_tail_q == gate.wr_tail_q);
      assert (gold.wr_trailer_q == gate.wr_trailer_q);
      assert (gold.crc_part_q == gate.crc_part_q);
      assert (gold.crc_part_valid_q == gate.crc_part_valid_q);
      assert (gold.crc_part_head_q == gate.crc_part_head_q);
      assert (gold.crc_part_tail_q == gate.crc_part_tail_q);
      assert (gold.crc_state_q == gate.crc_state_q);
      assert (gold.crc_done_q == gate.crc_done_q);
      assert (gold.trailer_crc_q == gate.trailer_crc_q);
      assert (gold.trailer_valid_q == gate.trailer_valid_q);
      assert (gold.wr_slot_q == gate.wr_slot_q);
      assert (gold.rd_slot_q == gate.rd_slot_q);
      assert (gold.stored_q == gate.stored_q);
      assert (gold.store_tracked_q == gate.store_tracked_q);
      assert (gold.rd_beat_q == gate.rd_beat_q);
      assert (gold.rd_top_q == gate.rd_top_q);
      assert (gold.reserved_q == gate.reserved_q);
      assert (gold.rd_inflight_q == gate.rd_inflight_q);
      assert (gold.rd_bank_q == gate.rd_bank_q);
      assert (gold.rd_last_q == gate.rd_last_q);
      assert (rows_equal == '1);
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        assert (gold.queue_data_q[entry] == gate.queue_data_q[entry]);
        assert (gold.queue_last_q[entry] == gate.queue_last_q[entry]);
      end
      assert (gold.queue_head_q == gate.queue_head_q);
      assert (gold.queue_tail_q == gate.queue_tail_q);
      assert (gold.queue_count_q == gate.queue_count_q);
      assert (gold.out_valid_q == gate.out_valid_q);
      assert (gold.out_data_q == gate.out_data_q);
      assert (gold.out_last_q == gate.out_last_q);
      assert (gold.frame_event_q == gate.frame_event_q);
    end
  end

endmodule
