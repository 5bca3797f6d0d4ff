// Frame builder and stream output

module tbx_pkt
  import tbx_pkg::*;
#(
    parameter cfg_t CFG   = CFG_PRODUCT,
    parameter type  req_t = rec_t,
    parameter type  rsp_t = axis_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         frame_ready,
    // Only the sequence number and the output select of the waiting frame's header are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_hdr_t                   frame_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         frame_take,
    input  req_t                         rec,
    input  logic                         event_ready,
    input  logic          [SEQ_BITS-1:0] event_seq,
    output logic                         event_take,
    input  event_stream_t                event_in,
    output rsp_t                         axis,
    input  logic                         tready,
    output logic                         frame_event
);

  localparam int unsigned TONES = CFG.tones;
  localparam int unsigned EVENT_MAX = CFG.event_max;
  localparam int unsigned PLAIN_BEATS = frame_beats(CFG.tones);
  localparam int unsigned TRACKED_BEATS = frame_beats_tracked(CFG.tones);
  localparam int unsigned FRAME_BEATS = (TRACKED_BEATS > PLAIN_BEATS) ? TRACKED_BEATS : PLAIN_BEATS;
  localparam int unsigned SPARE_BEATS = FRAME_BEATS - PLAIN_BEATS;
  localparam int unsigned EVENT_FRAME_BEATS = event_frame_beats(CFG.event_max);
  localparam int unsigned EVENT_HEADER_BEATS = 2;
  localparam int unsigned FIFO_DEPTH = FRAME_BEATS;
  localparam int unsigned BEAT_INDEX_BITS = $clog2(FRAME_BEATS);
  localparam int unsigned LEVEL_BITS = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned PLAIN_RECORD_BYTES = 9;
  localparam int unsigned TRACKED_RECORD_BYTES = 12;
  localparam int unsigned RECORD_BITS = 8 * TRACKED_RECORD_BYTES;
  localparam int unsigned FILL_BITS = $clog2(AXIS_BYTES);
  localparam int unsigned PARTIAL_BITS = AXIS_BITS - 8;
  localparam int unsigned SPAN_BYTES = AXIS_BYTES + TRACKED_RECORD_BYTES - 1;
  localparam int unsigned SPAN_BITS = 8 * SPAN_BYTES;
  localparam int unsigned PLAIN_EMIT_FILL = AXIS_BYTES - PLAIN_RECORD_BYTES;
  localparam int unsigned TRACKED_EMIT_FILL = AXIS_BYTES - TRACKED_RECORD_BYTES;
  localparam int unsigned TONE_COUNT_BITS = 16;
  localparam int unsigned WIN_FLAG_BITS = 3;
  localparam logic [7:0] EVENT_FORMAT = 8'd2;
  localparam int unsigned CRC_BITS = 32;
  localparam int unsigned CRC_QUARTERS = AXIS_BITS / CRC_BITS;
  localparam int unsigned TRAILER_PAD_BITS = AXIS_BITS - CRC_BITS;
  localparam logic [CRC_BITS-1:0] CRC_POLY = 32'hEDB8_8320;
  localparam logic [CRC_BITS-1:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [CRC_BITS-1:0] CRC_FINAL_XOR = 32'hFFFF_FFFF;
  localparam logic [BEAT_INDEX_BITS-1:0] PLAIN_FINAL = BEAT_INDEX_BITS'(PLAIN_BEATS - 1);
  localparam logic [BEAT_INDEX_BITS-1:0] TRACKED_FINAL = BEAT_INDEX_BITS'(TRACKED_BEATS - 1);

  // Cycles from a take to the first record, 8 in the demodulator and 2 in the monitor
  localparam int unsigned RECORD_LEAD = 8 + LAT_QMON;

  typedef logic [AXIS_BITS-1:0] beat_t;
  typedef logic [CRC_BITS-1:0] crc_t;
  typedef logic [CRC_BITS-1:0][AXIS_BITS-1:0] data_matrix_t;
  typedef logic [CRC_BITS-1:0][CRC_BITS-1:0] state_matrix_t;
  typedef logic [LEVEL_BITS-1:0] level_t;

  // Reflected CRC-32 over the low bits of data, bit 0 first
  function automatic crc_t crc_advance(crc_t state, beat_t data, int unsigned bits);
    crc_t crc;
    logic feedback;
    crc = state;
    for (int unsigned b = 0; b < bits; b++) begin
      feedback = crc[0] ^ data[b];
      crc = crc >> 1;
      if (feedback) begin
        crc = crc ^ CRC_POLY;
      end
    end
    return crc;
  endfunction

  // Build the XOR masks of the beat data term
  function automatic data_matrix_t data_matrix();
    data_matrix_t matrix;
    crc_t column;
    for (int unsigned b = 0; b < AXIS_BITS; b++) begin
      column = crc_advance('0, beat_t'(1) << b, AXIS_BITS);
      for (int unsigned j = 0; j < CRC_BITS; j++) begin
        matrix[j][b] = column[j];
      end
    end
    return matrix;
  endfunction

  // Build the XOR masks of the state term over a run of zero bits
  function automatic state_matrix_t state_matrix(int unsigned bits);
    state_matrix_t matrix;
    crc_t column;
    for (int unsigned i = 0; i < CRC_BITS; i++) begin
      column = crc_advance(crc_t'(1) << i, '0, bits);
      for (int unsigned j = 0; j < CRC_BITS; j++) begin
        matrix[j][i] = column[j];
      end
    end
    return matrix;
  endfunction

  localparam data_matrix_t BEAT_DATA_MATRIX = data_matrix();
  localparam state_matrix_t BEAT_STATE_MATRIX = state_matrix(AXIS_BITS);
  localparam state_matrix_t PAD_STATE_MATRIX = state_matrix(TRAILER_PAD_BITS);
  localparam crc_t BEAT_INIT_TERM = crc_advance(CRC_INIT, '0, AXIS_BITS);

  // Multiply a state by a matrix over GF(2)
  function automatic crc_t state_term(state_matrix_t matrix, crc_t state);
    crc_t term;
    for (int unsigned j = 0; j < CRC_BITS; j++) begin
      term[j] = ^(matrix[j] & state);
    end
    return term;
  endfunction

  // Input stage
  // Only the header of rec_q is used, because the control bits travel in reset flops and the
  // record bytes in record_q, and only the fields of the second head beat of event_hdr_q
  /* verilator lint_off UNUSEDSIGNAL */
  req_t                                           rec_q;
  event_hdr_t                                     event_hdr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                           rec_keep;
  logic                                           rec_valid_q;
  logic                                           rec_first_q;
  logic                                           rec_last_q;
  logic       [    RECORD_BITS-1:0]               record_q;
  logic                                           tracked;

  // Record packer
  logic       [      FILL_BITS-1:0]               fill_q;
  logic       [   PARTIAL_BITS-1:0]               partial_q;
  logic       [   PARTIAL_BITS-1:0]               partial_used;
  logic       [      SPAN_BITS-1:0]               window;
  logic       [      FILL_BITS-1:0]               fill_step;
  logic                                           pack_emit;

  // Event frame input
  logic                                           event_head;
  logic                                           event_item;
  logic                                           event_head_q;
  logic                                           event_head_last_q;
  level_t                                         event_spare_q;

  // Beat to the FIFO
  logic                                           beat_valid;
  beat_t                                          beat_data;
  logic                                           beat_head;
  logic                                           beat_tail;
  logic                                           beat_trailer;
  logic                                           wr_valid_q;
  beat_t                                          wr_data_q;
  logic                                           wr_head_q;
  logic                                           wr_tail_q;
  logic                                           wr_trailer_q;

  // CRC pipeline
  logic                                           crc_feed;
  logic       [   CRC_QUARTERS-1:0][CRC_BITS-1:0] crc_part_q;
  logic                                           crc_part_valid_q;
  logic                                           crc_part_head_q;
  logic                                           crc_part_tail_q;
  crc_t                                           crc_part_sum;
  crc_t                                           crc_state_q;
  logic                                           crc_done_q;
  crc_t                                           trailer_crc_q;
  logic                                           trailer_valid_q;

  // Frame choice
  logic                                           window_suppressed;
  logic                                           window_waiting;
  logic                                           records_pending_q;
  logic                                           order_seen_q;
  logic       [       SEQ_BITS-1:0]               order_difference;
  logic                                           order_window_first_q;
  logic       [       SEQ_BITS-1:0]               order_window_seq_q;
  logic       [       SEQ_BITS-1:0]               order_event_seq_q;
  logic                                           order_valid;
  logic                                           window_turn;
  logic                                           event_turn;
  logic                                           window_take;

  // Reservation and the frame in the store
  level_t                                         reserved_q;
  level_t                                         reserved_kept;
  level_t                                         reserved_next;
  logic                                           take_allowed_q;
  logic       [BEAT_INDEX_BITS-1:0]               frame_final_q;
  logic                                           rd_go;
  level_t                                         stored_q;

  // Capture the record stream, leaving out the records of suppressed window frames
  assign rec_keep = rec.valid && (rec.hdr.capture.output_sel != OUTPUT_EVENTS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q <= 1'b0;
      rec_first_q <= 1'b0;
      rec_last_q  <= 1'b0;
    end else begin
      rec_valid_q <= rec_keep;
      rec_first_q <= rec_keep && rec.first;
      rec_last_q  <= rec_keep && rec.last;
    end
  end

  // Lay out the record bytes by format, format 0 sending bit 7 of the flag byte as zero
  always_ff @(posedge clk) begin
    rec_q <= rec;
    if (rec.hdr.format) begin
      record_q <= {rec.offset, 8'd0, rec.flags, rec.q, rec.i};
    end else begin
      record_q <= RECORD_BITS'({1'b0, rec.flags[FLAG_RETUNE-1:0], rec.q, rec.i});
    end
  end

  assign tracked = rec_q.hdr.format;

  // Place the record after the bytes already held
  assign partial_used = rec_first_q ? '0 : partial_q;
  assign window = (SPAN_BITS'(record_q) << {fill_q, 3'b000}) | SPAN_BITS'(partial_used);
  assign pack_emit = rec_valid_q
      && (fill_q >= (tracked ? FILL_BITS'(TRACKED_EMIT_FILL) : FILL_BITS'(PLAIN_EMIT_FILL)));
  assign fill_step = tracked ? FILL_BITS'(TRACKED_RECORD_BYTES) : FILL_BITS'(PLAIN_RECORD_BYTES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (rec_valid_q) begin
      fill_q <= fill_q + fill_step;
    end
  end

  always_ff @(posedge clk) begin
    if (rec_valid_q) begin
      partial_q <= pack_emit ? PARTIAL_BITS'(window[SPAN_BITS-1:AXIS_BITS])
                             : window[PARTIAL_BITS-1:0];
    end
  end

  // Hold the head of an event frame for its second beat
  assign event_head = event_in.valid && event_in.head;
  assign event_item = event_in.valid && !event_in.head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_head_q      <= 1'b0;
      event_head_last_q <= 1'b0;
    end else begin
      event_head_q      <= event_head;
      event_head_last_q <= event_head && event_in.last;
    end
  end

  always_ff @(posedge clk) begin
    if (event_head) begin
      event_hdr_q   <= event_in.hdr;
      event_spare_q <= level_t'(EVENT_MAX) - level_t'(event_in.hdr.events);
    end
  end

  // Pick the next beat of the frame
  always_comb begin
    beat_valid   = 1'b1;
    beat_data    = '0;
    beat_head    = 1'b0;
    beat_tail    = 1'b0;
    beat_trailer = 1'b0;
    if (rec_keep && rec.first) begin
      beat_data = {rec.hdr.timestamp, rec.hdr.epoch, rec.hdr.seq};
      beat_head = 1'b1;
    end else if (rec_first_q) begin
      beat_data = {
        64'd0,
        rec_q.hdr.sweep,
        7'd0,
        rec_q.hdr.format,
        (8 - WIN_FLAG_BITS)'(0),
        rec_q.hdr.win_flags[WIN_FLAG_BITS-1:0],
        TONE_COUNT_BITS'(TONES),
        rec_q.hdr.n
      };
    end else if (pack_emit) begin
      beat_data = window[AXIS_BITS-1:0];
      beat_tail = rec_last_q;
    end else if (event_head) begin
      beat_data = {event_in.hdr.hdr.timestamp, event_in.hdr.hdr.epoch, event_in.hdr.hdr.seq};
      beat_head = 1'b1;
    end else if (event_head_q) begin
      beat_data = {
        event_hdr_q.triggers,
        event_hdr_q.vetoed,
        event_hdr_q.lost,
        event_hdr_q.events,
        event_hdr_q.hdr.sweep,
        EVENT_FORMAT,
        (8 - WIN_FLAG_BITS)'(0),
        event_hdr_q.hdr.win_flags[WIN_FLAG_BITS-1:0],
        TONE_COUNT_BITS'(TONES),
        event_hdr_q.hdr.n
      };
      beat_tail = event_head_last_q;
    end else if (event_item) begin
      beat_data = event_in.beat;
      beat_tail = event_in.last;
    end else if (trailer_valid_q) begin
      beat_data    = {trailer_crc_q, TRAILER_PAD_BITS'(0)};
      beat_trailer = 1'b1;
    end else begin
      beat_valid = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q   <= 1'b0;
      wr_head_q    <= 1'b0;
      wr_tail_q    <= 1'b0;
      wr_trailer_q <= 1'b0;
    end else begin
      wr_valid_q   <= beat_valid;
      wr_head_q    <= beat_valid && beat_head;
      wr_tail_q    <= beat_valid && beat_tail;
      wr_trailer_q <= beat_valid && beat_trailer;
    end
  end

  always_ff @(posedge clk) begin
    wr_data_q <= beat_data;
  end

  // Fold each beat quarter into its share of the data term
  assign crc_feed = wr_valid_q && !wr_trailer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_part_valid_q <= 1'b0;
      crc_part_head_q  <= 1'b0;
      crc_part_tail_q  <= 1'b0;
    end else begin
      crc_part_valid_q <= crc_feed;
      crc_part_head_q  <= crc_feed && wr_head_q;
      crc_part_tail_q  <= crc_feed && wr_tail_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned part = 0; part < CRC_QUARTERS; part++) begin
      for (int unsigned j = 0; j < CRC_BITS; j++) begin
        crc_part_q[part][j] <= ^(wr_data_q[part*CRC_BITS+:CRC_BITS]
                                 & BEAT_DATA_MATRIX[j][part*CRC_BITS+:CRC_BITS]);
      end
    end
  end

  // Advance the CRC state by one beat
  always_comb begin
    crc_part_sum = '0;
    for (int unsigned part = 0; part < CRC_QUARTERS; part++) begin
      crc_part_sum = crc_part_sum ^ crc_part_q[part];
    end
  end

  always_ff @(posedge clk) begin
    if (crc_part_valid_q) begin
      crc_state_q <= crc_part_sum ^
          (crc_part_head_q ? BEAT_INIT_TERM : state_term(BEAT_STATE_MATRIX, crc_state_q));
    end
  end

  // Run the state over the zero pad and finish the CRC
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_done_q      <= 1'b0;
      trailer_valid_q <= 1'b0;
    end else begin
      crc_done_q      <= crc_part_valid_q && crc_part_tail_q;
      trailer_valid_q <= crc_done_q;
    end
  end

  always_ff @(posedge clk) begin
    if (crc_done_q) begin
      trailer_crc_q <= state_term(PAD_STATE_MATRIX, crc_state_q) ^ CRC_FINAL_XOR;
    end
  end

  // Take a suppressed window frame as soon as the result buffer's reader is free
  // Its records pass without a beat, so it needs no room and never waits for the FIFO.
  assign window_suppressed = frame_hdr.capture.output_sel == OUTPUT_EVENTS;
  assign window_waiting    = frame_ready && !window_suppressed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_pending_q <= 1'b0;
    end else if (frame_take) begin
      records_pending_q <= 1'b1;
    end else if (rec.valid && rec.last) begin
      records_pending_q <= 1'b0;
    end
  end

  // Order the two waiting frames a cycle ahead of the take
  // The difference is registered to keep the 32-bit subtract out of the take path. A take by
  // order waits while either sequence number differs from the registered pair, because the
  // demodulators and the event store can replace a waiting frame at a drop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_seen_q <= 1'b0;
    end else begin
      order_seen_q <= window_waiting && event_ready;
    end
  end

  assign order_difference = event_seq - frame_hdr.seq;

  always_ff @(posedge clk) begin
    order_window_seq_q   <= frame_hdr.seq;
    order_event_seq_q    <= event_seq;
    order_window_first_q <= !order_difference[SEQ_BITS-1];
  end

  assign order_valid = order_seen_q
      && ({frame_hdr.seq, event_seq} == {order_window_seq_q, order_event_seq_q});
  assign window_turn = !event_ready || (order_valid && order_window_first_q);
  assign event_turn = !window_waiting || (order_valid && !order_window_first_q);

  // Start a frame of either kind only when the frame before it has left the FIFO
  assign frame_take  = frame_ready && !records_pending_q
      && (window_suppressed || (take_allowed_q && window_turn));
  assign window_take = frame_take && !window_suppressed;
  assign event_take = event_ready && take_allowed_q && event_turn;

  // Reserve the longest frame of the kind at the take, give back the spare beats once the
  // header shows the length, and release the rest beat by beat
  // A take needs every beat of the frame before it read, so a format 0 frame waits as it did
  // when the FIFO held one format 0 frame and the stream keeps its timing.
  always_comb begin
    reserved_kept = reserved_q;
    if (rec_first_q && !tracked) begin
      reserved_kept = reserved_kept - level_t'(SPARE_BEATS);
    end
    if (event_head_q) begin
      reserved_kept = reserved_kept - event_spare_q;
    end
    if (rd_go) begin
      reserved_kept = reserved_kept - 1'b1;
    end
  end

  // A take finds nothing reserved, so it loads the reservation rather than adding to it
  always_comb begin
    if (window_take) begin
      reserved_next = level_t'(FRAME_BEATS);
    end else if (event_take) begin
      reserved_next = level_t'(EVENT_FRAME_BEATS);
    end else begin
      reserved_next = reserved_kept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q     <= '0;
      take_allowed_q <= 1'b0;
    end else begin
      reserved_q     <= reserved_next;
      take_allowed_q <= !window_take && !event_take && (reserved_kept == '0);
    end
  end

  // Note the last beat of the frame in the store from its header
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_final_q <= '0;
    end else if (rec_first_q) begin
      frame_final_q <= tracked ? TRACKED_FINAL : PLAIN_FINAL;
    end else if (event_head) begin
      frame_final_q <= BEAT_INDEX_BITS'(event_in.hdr.events) + BEAT_INDEX_BITS'(EVENT_HEADER_BEATS);
    end
  end

  tbx_pkt_fifo #(
      .DEPTH(FIFO_DEPTH),
      .rsp_t(rsp_t)
  ) u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_valid   (wr_valid_q),
      .wr_data    (wr_data_q),
      .frame_final(frame_final_q),
      .rd_go      (rd_go),
      .stored     (stored_q),
      .axis       (axis),
      .tready     (tready),
      .frame_event(frame_event)
  );

  // Check that frames of both kinds fit the FIFO
  if (EVENT_FRAME_BEATS > FIFO_DEPTH || EVENT_MAX == 0) begin : g_event_check
    $error("tbx_pkt: an event frame of %0d beats does not fit %0d", EVENT_FRAME_BEATS, FIFO_DEPTH);
  end

`ifndef SYNTHESIS
  // Gate the checks through a net of their own, so that lint sees rst_n as asynchronous only
  logic checks_off;
  assign checks_off = !rst_n;

  localparam int unsigned FRAMES_IN_FLIGHT = 3;

  logic                        awaiting_q;
  logic                        awaiting_suppressed_q;
  logic [        SEQ_BITS-1:0] awaiting_seq_q;
  logic                        event_awaiting_q;
  logic                        event_streaming_q;
  logic [EVENT_COUNT_BITS-1:0] event_items_q;
  logic [   TONE_INDEX_BITS:0] record_count_q;
  logic [ BEAT_INDEX_BITS-1:0] out_beat_q;
  logic [ BEAT_INDEX_BITS-1:0] written_q;
  logic                        writing_q;
  logic                        head_from_event_q;
  logic [                 1:0] window_heads_owed_q;
  logic [                 1:0] event_heads_owed_q;
  logic                        accept;
  logic                        frame_end;
  logic                        frame_start;
  logic [ BEAT_INDEX_BITS-1:0] start_final;
  logic [ BEAT_INDEX_BITS-1:0] final_order_q         [FRAMES_IN_FLIGHT];
  logic [                 1:0] final_count_q;
  logic [                 1:0] final_slot;
  logic                        window_started_q;
  logic [        SEQ_BITS-1:0] window_started_seq_q;
  logic                        event_started_q;
  logic [        SEQ_BITS-1:0] event_started_seq_q;

  assign accept    = axis.tvalid && tready;
  assign frame_end = accept && axis.tlast;

  // Keep the last beat index of the frames between their header and their tlast, oldest first
  // Three can be in flight, because a three-beat event frame can leave the store while the last
  // beat of the frame before it still waits in the output queue.
  assign frame_start = rec_first_q || event_head_q;
  assign start_final = rec_first_q ? (tracked ? TRACKED_FINAL : PLAIN_FINAL) : frame_final_q;
  assign final_slot  = final_count_q - 2'(frame_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_order_q <= '{default: '0};
      final_count_q <= '0;
    end else begin
      if (frame_end) begin
        for (int slot = 0; slot < FRAMES_IN_FLIGHT - 1; slot++) begin
          final_order_q[slot] <= final_order_q[slot+1];
        end
      end

      if (frame_start && final_slot < 2'(FRAMES_IN_FLIGHT)) begin
        final_order_q[final_slot] <= start_final;
      end

      final_count_q <= final_count_q + 2'(frame_start) - 2'(frame_end);
    end
  end

  // Count the beats written of the frame in the store, the head beat being beat 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q         <= '0;
      writing_q         <= 1'b0;
      head_from_event_q <= 1'b0;
    end else begin
      if (wr_valid_q) begin
        written_q <= wr_head_q ? BEAT_INDEX_BITS'(1) : written_q + 1'b1;
        writing_q <= !wr_trailer_q;
      end
      head_from_event_q <= event_head;
    end
  end

  // Track the frames promised by the takes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awaiting_q            <= 1'b0;
      awaiting_suppressed_q <= 1'b0;
      awaiting_seq_q        <= '0;
      event_awaiting_q      <= 1'b0;
      event_streaming_q     <= 1'b0;
      event_items_q         <= '0;
      record_count_q        <= '0;
      out_beat_q            <= '0;
      window_heads_owed_q   <= '0;
      event_heads_owed_q    <= '0;
    end else begin
      if (frame_take) begin
        awaiting_q            <= 1'b1;
        awaiting_suppressed_q <= window_suppressed;
        awaiting_seq_q        <= frame_hdr.seq;
      end else if (rec.valid && rec.last) begin
        awaiting_q <= 1'b0;
      end
      if (event_take) begin
        event_awaiting_q <= 1'b1;
      end else if (event_in.valid && event_in.last) begin
        event_awaiting_q <= 1'b0;
      end
      if (event_head) begin
        event_streaming_q <= !event_in.last;
        event_items_q     <= '0;
      end else if (event_item) begin
        event_streaming_q <= !event_in.last;
        event_items_q     <= event_items_q + 1'b1;
      end
      if (rec.valid) begin
        record_count_q <= rec.last ? '0 : record_count_q + 1'b1;
      end
      if (accept) begin
        out_beat_q <= axis.tlast ? '0 : out_beat_q + 1'b1;
      end
      window_heads_owed_q <= window_heads_owed_q + 2'(window_take)
          - 2'(wr_valid_q && wr_head_q && !head_from_event_q);
      event_heads_owed_q <= event_heads_owed_q + 2'(event_take)
          - 2'(wr_valid_q && wr_head_q && head_from_event_q);
    end
  end

  // Note the sequence number of the last frame started of each kind
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_started_q     <= 1'b0;
      window_started_seq_q <= '0;
      event_started_q      <= 1'b0;
      event_started_seq_q  <= '0;
    end else begin
      if (window_take) begin
        window_started_q     <= 1'b1;
        window_started_seq_q <= frame_hdr.seq;
      end
      if (event_take) begin
        event_started_q     <= 1'b1;
        event_started_seq_q <= event_seq;
      end
    end
  end

  // Stream rules
  a_tvalid_low_in_reset :
  assert property (@(posedge clk) checks_off |-> !axis.tvalid)
  else $error("tbx_pkt: tvalid high in reset");

  a_take_not_in_reset :
  assert property (@(posedge clk) checks_off |-> !frame_take && !event_take)
  else $error("tbx_pkt: take in reset");

  a_stable_under_backpressure :
  assert property (@(posedge clk) disable iff (checks_off)
    axis.tvalid && !tready |=> axis.tvalid && $stable(
      axis.tdata
  ) && $stable(
      axis.tlast
  ))
  else $error("tbx_pkt: beat changed while stalled");

  a_tkeep_full :
  assert property (@(posedge clk) disable iff (checks_off) axis.tvalid |-> axis.tkeep == '1)
  else $error("tbx_pkt: partial beat");

  a_tlast_on_final_beat :
  assert property (@(posedge clk) disable iff (checks_off)
    accept |-> final_count_q != '0 && (axis.tlast == (out_beat_q == final_order_q[0])))
  else
    $error(
        "tbx_pkt: tlast %0b on beat %0d of a frame of %0d",
        $sampled(
            axis.tlast
        ),
        $sampled(
            out_beat_q
        ),
        $sampled(
            final_order_q[0]
        ) + 1'b1
    );

  a_frame_beats_written :
  assert property (@(posedge clk) disable iff (checks_off)
    wr_valid_q && wr_trailer_q |-> written_q == frame_final_q)
  else
    $error(
        "tbx_pkt: trailer after %0d beats in a frame of %0d",
        $sampled(
            written_q
        ),
        $sampled(
            frame_final_q
        ) + 1'b1
    );

  a_beats_inside_frames :
  assert property (@(posedge clk) disable iff (checks_off) wr_valid_q |-> (wr_head_q != writing_q))
  else $error("tbx_pkt: beat written outside a frame or head inside one");

  a_frames_in_flight :
  assert property (@(posedge clk) disable iff (checks_off)
    frame_start && !frame_end |-> final_count_q < 2'(FRAMES_IN_FLIGHT))
  else $error("tbx_pkt: more than three frames between header and tlast");

  a_frame_event :
  assert property (@(posedge clk) disable iff (checks_off) frame_event == $past(
      accept && axis.tlast
  ))
  else $error("tbx_pkt: frame event out of step with tlast");

  // FIFO levels
  a_stored_within_reserved :
  assert property (@(posedge clk) disable iff (checks_off)
    stored_q <= reserved_q && reserved_q <= level_t'(FIFO_DEPTH))
  else $error("tbx_pkt: more beats stored than reserved");

  a_room_at_write :
  assert property (@(posedge clk) disable iff (checks_off) wr_valid_q |-> stored_q < reserved_q)
  else $error("tbx_pkt: beat written beyond its frame's reservation");

  a_whole_reserve_at_header :
  assert property (@(posedge clk) disable iff (checks_off)
    rec_first_q |-> !window_take && !event_take && reserved_q == level_t'(FRAME_BEATS)
        && stored_q == '0)
  else $error("tbx_pkt: header met a partial reservation or an earlier frame in the store");

  a_whole_reserve_at_event_head :
  assert property (@(posedge clk) disable iff (checks_off)
    event_head |-> !window_take && !event_take && reserved_q == level_t'(EVENT_FRAME_BEATS)
        && stored_q == '0)
  else $error("tbx_pkt: event head met a partial reservation or an earlier frame in the store");

  // Take handshakes
  a_take_with_ready_and_room :
  assert property (@(posedge clk) disable iff (checks_off)
    window_take |-> frame_ready && reserved_q == '0)
  else $error("tbx_pkt: take without a ready frame or room");

  a_take_with_reader_free :
  assert property (@(posedge clk) disable iff (checks_off) frame_take |-> !awaiting_q)
  else $error("tbx_pkt: take while the records of a frame are still coming");

  a_event_take_when_empty :
  assert property (@(posedge clk) disable iff (checks_off)
    event_take |-> event_ready && reserved_q == '0 && stored_q == '0 && !event_awaiting_q)
  else $error("tbx_pkt: event take without a ready event frame or an empty FIFO");

  a_take_finds_nothing_reserved :
  assert property (@(posedge clk) disable iff (checks_off)
    window_take || event_take |-> reserved_kept == '0)
  else $error("tbx_pkt: take with beats still reserved");

  a_one_reserving_take :
  assert property (@(posedge clk) disable iff (checks_off) !(window_take && event_take))
  else $error("tbx_pkt: window and event frame taken together");

  // Output order
  a_window_order :
  assert property (@(posedge clk) disable iff (checks_off)
    window_take |-> (!window_started_q || $signed(
      frame_hdr.seq - window_started_seq_q
  ) > 0) && (!event_started_q || $signed(
      frame_hdr.seq - event_started_seq_q
  ) > 0))
  else $error("tbx_pkt: window frame %0d started out of order", frame_hdr.seq);

  a_event_order :
  assert property (@(posedge clk) disable iff (checks_off)
    event_take |-> (!event_started_q || $signed(
      event_seq - event_started_seq_q
  ) > 0) && (!window_started_q || $signed(
      event_seq - window_started_seq_q
  ) >= 0))
  else $error("tbx_pkt: event frame %0d started out of order", event_seq);

  a_lower_waiting_first :
  assert property (@(posedge clk) disable iff (checks_off) window_take && event_ready |-> $signed(
      event_seq - frame_hdr.seq
  ) >= 0)
  else $error("tbx_pkt: window frame taken ahead of an earlier event frame");

  a_event_before_later_window :
  assert property (@(posedge clk) disable iff (checks_off) event_take && window_waiting |-> $signed(
      frame_hdr.seq - event_seq
  ) > 0)
  else $error("tbx_pkt: event frame taken ahead of a window frame of its window or earlier");

  // Suppressed window frames
  a_suppressed_records :
  assert property (@(posedge clk) disable iff (checks_off)
    rec.valid && rec.first |-> awaiting_suppressed_q == !rec_keep && rec.hdr.seq == awaiting_seq_q)
  else $error("tbx_pkt: records do not match the frame taken");

  a_no_suppressed_beat :
  assert property (@(posedge clk) disable iff (checks_off)
    wr_valid_q && wr_head_q |-> head_from_event_q ? event_heads_owed_q != '0
                                                  : window_heads_owed_q != '0)
  else $error("tbx_pkt: frame head written without a take that owes it");

  a_heads_owed :
  assert property (@(posedge clk) disable iff (checks_off)
    window_heads_owed_q <= 2'd1 && event_heads_owed_q <= 2'd1)
  else $error("tbx_pkt: more than one frame taken and not started");

  // Event frame stream
  a_event_items_after_take :
  assert property (@(posedge clk) disable iff (checks_off) event_in.valid |-> event_awaiting_q)
  else $error("tbx_pkt: event item without a take");

  a_event_head_first :
  assert property (@(posedge clk) disable iff (checks_off)
    event_in.valid |-> event_in.head == !event_streaming_q)
  else $error("tbx_pkt: event head out of place");

  a_event_gap_after_head :
  assert property (@(posedge clk) disable iff (checks_off) event_head_q |-> !event_in.valid)
  else $error("tbx_pkt: event item in the cycle after the head");

  a_event_count_in_range :
  assert property (@(posedge clk) disable iff (checks_off)
    event_head |-> 32'(event_in.hdr.events) <= EVENT_MAX)
  else $error("tbx_pkt: event frame of %0d events", event_in.hdr.events);

  a_event_count_kept :
  assert property (@(posedge clk) disable iff (checks_off)
    event_in.valid && event_in.last |-> (event_in.head ? event_in.hdr.events == '0
                                                       : event_items_q + 1'b1 == event_hdr_q.events))
  else $error("tbx_pkt: event frame items differ from the count in its head");

  // Record stream
  a_records_follow_take :
  assert property (@(posedge clk) disable iff (checks_off)
    frame_take |-> ##[1:RECORD_LEAD] (rec.valid && rec.first))
  else $error("tbx_pkt: records late after the take");

  a_records_only_when_taken :
  assert property (@(posedge clk) disable iff (checks_off) rec.valid |-> awaiting_q)
  else $error("tbx_pkt: record without a take");

  a_records_contiguous :
  assert property (@(posedge clk) disable iff (checks_off)
    rec.valid && !rec.last |=> rec.valid && !rec.first)
  else $error("tbx_pkt: gap inside a frame");

  a_header_steady :
  assert property (@(posedge clk) disable iff (checks_off)
    rec.valid && !rec.first |-> rec.hdr == $past(
      rec.hdr
  ))
  else $error("tbx_pkt: header changed inside a frame");

  a_first_at_tone_zero :
  assert property (@(posedge clk) disable iff (checks_off)
    rec.valid |-> (rec.first == (record_count_q == '0)))
  else $error("tbx_pkt: first marker away from tone 0");

  a_last_at_final_tone :
  assert property (@(posedge clk) disable iff (checks_off)
    rec.valid |-> (rec.last == (record_count_q == (TONE_INDEX_BITS + 1)'(TONES - 1))))
  else $error("tbx_pkt: last marker away from the final tone");

  // Beat assembly
  a_one_beat_source :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(
      {
        rec_keep && rec.first,
        rec_first_q,
        pack_emit,
        event_head,
        event_head_q,
        event_item,
        trailer_valid_q
      }
  ))
  else $error("tbx_pkt: two beat sources in one cycle");

  a_fill_empty_at_frame_edges :
  assert property (@(posedge clk) disable iff (checks_off)
    (rec_first_q || event_head || trailer_valid_q) |-> fill_q == '0)
  else $error("tbx_pkt: records not aligned to beats");

  a_tail_beat_ends_records :
  assert property (@(posedge clk) disable iff (checks_off)
    rec_last_q |-> pack_emit && fill_q == (tracked ? FILL_BITS'(TRACKED_EMIT_FILL)
                                                    : FILL_BITS'(PLAIN_EMIT_FILL)))
  else $error("tbx_pkt: last record leaves a partial beat");
`endif

endmodule
