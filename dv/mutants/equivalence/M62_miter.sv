// Frame builder against its mutant

module tbx_pkt_miter
  import tbx_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         ready_next,
    input frame_hdr_t                   frame_hdr,
    input rec_t                         rec,
    input logic                         event_ready_next,
    input logic          [SEQ_BITS-1:0] event_seq,
    input event_stream_t                event_in,
    input logic                         tready
);

  localparam int unsigned PLAIN_BEATS = frame_beats(CFG_BUILD.tones);
  localparam int unsigned TRACKED_BEATS = frame_beats_tracked(CFG_BUILD.tones);
  localparam int unsigned FRAME_BEATS = (TRACKED_BEATS > PLAIN_BEATS) ? TRACKED_BEATS : PLAIN_BEATS;
  localparam int unsigned BANKS = 3;
  localparam int unsigned BANK_ROWS = FRAME_BEATS / BANKS;
  localparam int unsigned RAM_ROWS = BANK_ROWS - 1;
  localparam int unsigned QUEUE_DEPTH = 3;

  logic              frame_ready;
  logic              event_ready;
  logic              started = 1'b0;
  logic              gold_take;
  logic              gate_take;
  logic              gold_event_take;
  logic              gate_event_take;
  axis_t             gold_axis;
  axis_t             gate_axis;
  logic              gold_frame_event;
  logic              gate_frame_event;
  logic [BANKS-1:0]  rows_equal;

  // Drive both ready inputs from flops on the same reset, as the bank states of tbx_demod and
  // tbx_event do. Any sequence of values is possible, but each is low in reset and in the first
  // cycle after. Every other input is free.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_ready <= 1'b0;
      event_ready <= 1'b0;
    end else begin
      frame_ready <= ready_next;
      event_ready <= event_ready_next;
    end
  end

  tbx_pkt #(
      .CFG  (CFG_BUILD),
      .req_t(rec_t),
      .rsp_t(axis_t)
  ) gold (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_ready(frame_ready),
      .frame_hdr  (frame_hdr),
      .frame_take (gold_take),
      .rec        (rec),
      .event_ready(event_ready),
      .event_seq  (event_seq),
      .event_take (gold_event_take),
      .event_in   (event_in),
      .axis       (gold_axis),
      .tready     (tready),
      .frame_event(gold_frame_event)
  );

  tbx_pkt_gate #(
      .CFG  (CFG_BUILD),
      .req_t(rec_t),
      .rsp_t(axis_t)
  ) gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_ready(frame_ready),
      .frame_hdr  (frame_hdr),
      .frame_take (gate_take),
      .rec        (rec),
      .event_ready(event_ready),
      .event_seq  (event_seq),
      .event_take (gate_event_take),
      .event_in   (event_in),
      .axis       (gate_axis),
      .tready     (tready),
      .frame_event(gate_frame_event)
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
      assert (gold_event_take == gate_event_take);
      assert (gold_axis == gate_axis);
      assert (gold_frame_event == gate_frame_event);
    end
  end

  // Compare the frame store row by row
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    always_comb begin
      rows_equal[bank] = gold.u_fifo.g_bank[bank].u_ram.rdata
          == gate.u_fifo.g_bank[bank].u_ram.rdata;
      rows_equal[bank] = rows_equal[bank]
          && (gold.u_fifo.top_row_q[bank] == gate.u_fifo.top_row_q[bank]);
      for (int row = 0; row < RAM_ROWS; row++) begin
        rows_equal[bank] = rows_equal[bank] && (gold.u_fifo.g_bank[bank].u_ram.g_flops.mem[row]
            == gate.u_fifo.g_bank[bank].u_ram.g_flops.mem[row]);
      end
    end
  end

  // Start both copies from one state, then hold every register equal but the take flag, which
  // may differ only while both ready inputs are low, so that the comparison is inductive
  always_comb begin
    if (!started) begin
      assume (gold.rec_q == gate.rec_q);
      assume (gold.record_q == gate.record_q);
      assume (gold.partial_q == gate.partial_q);
      assume (gold.event_hdr_q == gate.event_hdr_q);
      assume (gold.event_spare_q == gate.event_spare_q);
      assume (gold.wr_data_q == gate.wr_data_q);
      assume (gold.crc_part_q == gate.crc_part_q);
      assume (gold.crc_state_q == gate.crc_state_q);
      assume (gold.trailer_crc_q == gate.trailer_crc_q);
      assume (gold.order_window_first_q == gate.order_window_first_q);
      assume (gold.order_window_seq_q == gate.order_window_seq_q);
      assume (gold.order_event_seq_q == gate.order_event_seq_q);
      assume (gold.u_fifo.out_data_q == gate.u_fifo.out_data_q);
      assume (rows_equal == '1);
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        assume (gold.u_fifo.queue_data_q[entry] == gate.u_fifo.queue_data_q[entry]);
        assume (gold.u_fifo.queue_last_q[entry] == gate.u_fifo.queue_last_q[entry]);
      end
    end else begin
      assert (gold.take_allowed_q == gate.take_allowed_q || (!frame_ready && !event_ready));
      assert (gold.rec_q == gate.rec_q);
      assert (gold.record_q == gate.record_q);
      assert (gold.rec_valid_q == gate.rec_valid_q);
      assert (gold.rec_first_q == gate.rec_first_q);
      assert (gold.rec_last_q == gate.rec_last_q);
      assert (gold.fill_q == gate.fill_q);
      assert (gold.partial_q == gate.partial_q);
      assert (gold.event_head_q == gate.event_head_q);
      assert (gold.event_head_last_q == gate.event_head_last_q);
      assert (gold.event_hdr_q == gate.event_hdr_q);
      assert (gold.event_spare_q == gate.event_spare_q);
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
      assert (gold.records_pending_q == gate.records_pending_q);
      assert (gold.order_seen_q == gate.order_seen_q);
      assert (gold.order_window_first_q == gate.order_window_first_q);
      assert (gold.order_window_seq_q == gate.order_window_seq_q);
      assert (gold.order_event_seq_q == gate.order_event_seq_q);
      assert (gold.reserved_q == gate.reserved_q);
      assert (gold.frame_final_q == gate.frame_final_q);
      assert (gold.u_fifo.wr_slot_q == gate.u_fifo.wr_slot_q);
      assert (gold.u_fifo.rd_slot_q == gate.u_fifo.rd_slot_q);
      assert (gold.u_fifo.stored_q == gate.u_fifo.stored_q);
      assert (gold.u_fifo.rd_beat_q == gate.u_fifo.rd_beat_q);
      assert (gold.u_fifo.rd_inflight_q == gate.u_fifo.rd_inflight_q);
      assert (gold.u_fifo.rd_bank_q == gate.u_fifo.rd_bank_q);
      assert (gold.u_fifo.rd_last_q == gate.u_fifo.rd_last_q);
      assert (gold.u_fifo.rd_top_q == gate.u_fifo.rd_top_q);
      assert (rows_equal == '1);
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        assert (gold.u_fifo.queue_data_q[entry] == gate.u_fifo.queue_data_q[entry]);
        assert (gold.u_fifo.queue_last_q[entry] == gate.u_fifo.queue_last_q[entry]);
      end
      assert (gold.u_fifo.queue_head_q == gate.u_fifo.queue_head_q);
      assert (gold.u_fifo.queue_tail_q == gate.u_fifo.queue_tail_q);
      assert (gold.u_fifo.queue_count_q == gate.u_fifo.queue_count_q);
      assert (gold.u_fifo.out_valid_q == gate.u_fifo.out_valid_q);
      assert (gold.u_fifo.out_data_q == gate.u_fifo.out_data_q);
      assert (gold.u_fifo.out_last_q == gate.u_fifo.out_last_q);
      assert (gold.u_fifo.frame_event_q == gate.u_fifo.frame_event_q);
    end
  end

endmodule
