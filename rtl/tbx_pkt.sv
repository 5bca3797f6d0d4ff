// Frame builder and stream output

module tbx_pkt
  import tbx_pkg::*;
#(
    parameter cfg_t CFG   = CFG_PRODUCT,
    parameter type  req_t = rec_t,
    parameter type  rsp_t = axis_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic frame_ready,
    output logic frame_take,
    input  req_t rec,
    output rsp_t axis,
    input  logic tready,
    output logic frame_event
);

  localparam int unsigned TONES = CFG.tones;
  localparam int unsigned PLAIN_BEATS = frame_beats(CFG.tones);
  localparam int unsigned TRACKED_BEATS = frame_beats_tracked(CFG.tones);
  localparam int unsigned FRAME_BEATS = (TRACKED_BEATS > PLAIN_BEATS) ? TRACKED_BEATS : PLAIN_BEATS;
  localparam int unsigned SPARE_BEATS = FRAME_BEATS - PLAIN_BEATS;
  localparam int unsigned FIFO_DEPTH = FRAME_BEATS;
  localparam int unsigned ROOM_LIMIT = FIFO_DEPTH - FRAME_BEATS;
  localparam int unsigned BEAT_INDEX_BITS = $clog2(FRAME_BEATS);
  localparam int unsigned LEVEL_BITS = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned BANKS = 3;
  localparam int unsigned BANK_BITS = 2;
  localparam int unsigned BANK_ROWS = FIFO_DEPTH / BANKS;
  localparam int unsigned ROW_BITS = (BANK_ROWS > 1) ? $clog2(BANK_ROWS) : 1;
  localparam int unsigned RAM_ROWS = BANK_ROWS - 1;
  localparam int unsigned RAM_ROW_BITS = (RAM_ROWS > 1) ? $clog2(RAM_ROWS) : 1;
  localparam logic [ROW_BITS-1:0] TOP_ROW = ROW_BITS'(BANK_ROWS - 1);
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned QUEUE_BITS = 2;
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
  localparam int unsigned CRC_BITS = 32;
  localparam int unsigned CRC_QUARTERS = AXIS_BITS / CRC_BITS;
  localparam int unsigned TRAILER_PAD_BITS = AXIS_BITS - CRC_BITS;
  localparam logic [CRC_BITS-1:0] CRC_POLY = 32'hEDB8_8320;
  localparam logic [CRC_BITS-1:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [CRC_BITS-1:0] CRC_FINAL_XOR = 32'hFFFF_FFFF;

  // Cycles from a take to the first record, 8 in the demodulator and 2 in the monitor
  localparam int unsigned RECORD_LEAD = 8 + LAT_QMON;

  typedef logic [AXIS_BITS-1:0] beat_t;
  typedef logic [CRC_BITS-1:0] crc_t;
  typedef logic [CRC_BITS-1:0][AXIS_BITS-1:0] data_matrix_t;
  typedef logic [CRC_BITS-1:0][CRC_BITS-1:0] state_matrix_t;

  // Beat position in the frame store, banks taken in turn
  typedef struct packed {
    logic [ROW_BITS-1:0]  row;
    logic [BANK_BITS-1:0] bank;
  } slot_t;

  localparam slot_t LAST_SLOT = '{row: ROW_BITS'(BANK_ROWS - 1), bank: BANK_BITS'(BANKS - 1)};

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
  // record bytes in record_q
  /* verilator lint_off UNUSEDSIGNAL */
  req_t                                   rec_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   rec_valid_q;
  logic                                   rec_first_q;
  logic                                   rec_last_q;
  logic  [ RECORD_BITS-1:0]               record_q;
  logic                                   tracked;

  // Record packer
  logic  [   FILL_BITS-1:0]               fill_q;
  logic  [PARTIAL_BITS-1:0]               partial_q;
  logic  [PARTIAL_BITS-1:0]               partial_used;
  logic  [   SPAN_BITS-1:0]               window;
  logic  [   FILL_BITS-1:0]               fill_step;
  logic                                   pack_emit;

  // Beat to the FIFO
  logic                                   beat_valid;
  beat_t                                  beat_data;
  logic                                   beat_head;
  logic                                   beat_tail;
  logic                                   beat_trailer;
  logic                                   wr_valid_q;
  beat_t                                  wr_data_q;
  logic                                   wr_head_q;
  logic                                   wr_tail_q;
  logic                                   wr_trailer_q;

  // CRC pipeline
  logic                                   crc_feed;
  logic  [CRC_QUARTERS-1:0][CRC_BITS-1:0] crc_part_q;
  logic                                   crc_part_valid_q;
  logic                                   crc_part_head_q;
  logic                                   crc_part_tail_q;
  crc_t                                   crc_part_sum;
  crc_t                                   crc_state_q;
  logic                                   crc_done_q;
  crc_t                                   trailer_crc_q;
  logic                                   trailer_valid_q;

  // FIFO pointers and levels
  slot_t                                  wr_slot_q;
  slot_t                                  rd_slot_q;
  logic  [  LEVEL_BITS-1:0]               stored_q;
  logic  [  LEVEL_BITS-1:0]               reserved_q;
  logic  [  LEVEL_BITS-1:0]               reserved_next;
  logic                                   take_allowed_q;
  logic                                   store_tracked_q;
  logic  [BEAT_INDEX_BITS-1:0]            rd_beat_q;
  logic                                   rd_final;
  logic                                   rd_go;
  logic                                   rd_inflight_q;
  logic  [   BANK_BITS-1:0]               rd_bank_q;
  logic                                   rd_last_q;
  logic                                   rd_top_q;
  logic                                   wr_top;
  logic                                   rd_top;
  beat_t                                  bank_rdata       [      BANKS];
  beat_t                                  top_row_q        [      BANKS];

  // Output queue and register
  beat_t                                  queue_data_q     [QUEUE_DEPTH];
  logic                                   queue_last_q     [QUEUE_DEPTH];
  logic  [  QUEUE_BITS-1:0]               queue_head_q;
  logic  [  QUEUE_BITS-1:0]               queue_tail_q;
  logic  [  QUEUE_BITS-1:0]               queue_count_q;
  beat_t                                  read_data;
  beat_t                                  head_data;
  logic                                   head_last;
  logic                                   queue_push;
  logic                                   queue_pop;
  logic                                   out_valid_q;
  beat_t                                  out_data_q;
  logic                                   out_last_q;
  logic                                   frame_event_q;

  // Advance a ring index
  function automatic logic [QUEUE_BITS-1:0] queue_next(logic [QUEUE_BITS-1:0] index);
    return (index == QUEUE_BITS'(QUEUE_DEPTH - 1)) ? '0 : index + 1'b1;
  endfunction

  function automatic slot_t slot_next(slot_t slot);
    slot_t next;
    next = slot;
    if (slot.bank == BANK_BITS'(BANKS - 1)) begin
      next.bank = '0;
      next.row  = (slot.row == LAST_SLOT.row) ? '0 : slot.row + 1'b1;
    end else begin
      next.bank = slot.bank + 1'b1;
    end
    return next;
  endfunction

  // Grant a take while the FIFO has room for a whole frame
  assign frame_take = frame_ready && take_allowed_q;

  // Capture the record stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q <= 1'b0;
      rec_first_q <= 1'b0;
      rec_last_q  <= 1'b0;
    end else begin
      rec_valid_q <= rec.valid;
      rec_first_q <= rec.valid && rec.first;
      rec_last_q  <= rec.valid && rec.last;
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

  // Pick the next beat of the frame
  always_comb begin
    beat_valid   = 1'b1;
    beat_data    = '0;
    beat_head    = 1'b0;
    beat_tail    = 1'b0;
    beat_trailer = 1'b0;
    if (rec.valid && rec.first) begin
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

  // Reserve the longer frame at the take, give back the spare beats once the header shows
  // format 0, and release the rest beat by beat
  // A take needs every beat of the frame before it read, so a format 0 frame waits as it did
  // when the FIFO held one format 0 frame and the stream keeps its timing.
  always_comb begin
    reserved_next = reserved_q;
    if (frame_take) begin
      reserved_next = reserved_next + LEVEL_BITS'(FRAME_BEATS);
    end
    if (rec_first_q && !tracked) begin
      reserved_next = reserved_next - LEVEL_BITS'(SPARE_BEATS);
    end
    if (rd_go) begin
      reserved_next = reserved_next - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q     <= '0;
      take_allowed_q <= 1'b0;
    end else begin
      reserved_q     <= reserved_next;
      take_allowed_q <= (reserved_next <= LEVEL_BITS'(ROOM_LIMIT));
    end
  end

  // Read when a beat is stored, the queue has space and the bank is free.
  // Writes never wait, because records arrive one per cycle without gaps.
  assign rd_go = (stored_q != '0)
      && ((LEVEL_BITS'(queue_count_q) + LEVEL_BITS'(rd_inflight_q)) < LEVEL_BITS'(QUEUE_DEPTH))
      && !(wr_valid_q && (wr_slot_q.bank == rd_slot_q.bank));

  // Count the beats read of the frame in the store, which is the only frame there
  assign rd_final = rd_beat_q == (store_tracked_q ? BEAT_INDEX_BITS'(TRACKED_BEATS - 1)
                                                  : BEAT_INDEX_BITS'(PLAIN_BEATS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_slot_q       <= '0;
      rd_slot_q       <= '0;
      stored_q        <= '0;
      store_tracked_q <= 1'b0;
      rd_beat_q       <= '0;
      rd_inflight_q   <= 1'b0;
      rd_bank_q       <= '0;
      rd_last_q       <= 1'b0;
      rd_top_q        <= 1'b0;
    end else begin
      if (wr_valid_q) begin
        wr_slot_q <= slot_next(wr_slot_q);
      end
      if (rd_go) begin
        rd_slot_q <= slot_next(rd_slot_q);
        rd_beat_q <= rd_final ? '0 : rd_beat_q + 1'b1;
      end
      if (rec_first_q) begin
        store_tracked_q <= tracked;
      end
      stored_q      <= stored_q + LEVEL_BITS'(wr_valid_q) - LEVEL_BITS'(rd_go);
      rd_inflight_q <= rd_go;
      rd_bank_q     <= rd_slot_q.bank;
      rd_last_q     <= rd_final;
      rd_top_q      <= rd_top;
    end
  end

  // Store beats in three banks in turn, so that a write and a read rarely meet
  // The top row of each bank is kept in flops, so that the 257 rows of a bank at 1,024 tones
  // take one 256-row macro rather than a second one for a single row.
  assign wr_top = wr_slot_q.row == TOP_ROW;
  assign rd_top = rd_slot_q.row == TOP_ROW;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic                    write;
    logic                    read;
    logic [RAM_ROW_BITS-1:0] row;

    assign write = wr_valid_q && (wr_slot_q.bank == BANK_BITS'(bank));
    assign read  = rd_go && (rd_slot_q.bank == BANK_BITS'(bank));
    assign row   = write ? RAM_ROW_BITS'(wr_slot_q.row) : RAM_ROW_BITS'(rd_slot_q.row);

    always_ff @(posedge clk) begin
      if (write && wr_top) begin
        top_row_q[bank] <= wr_data_q;
      end
    end

    tbx_ram_sp #(
        .DEPTH(RAM_ROWS),
        .WIDTH(AXIS_BITS)
    ) u_ram (
        .clk  (clk),
        .en   ((write && !wr_top) || (read && !rd_top)),
        .we   (write),
        .addr (row),
        .wdata(wr_data_q),
        .rdata(bank_rdata[bank])
    );
  end

  // Check that the longer frame fills the three banks evenly, with a RAM row below the top row
  if (BANK_ROWS * BANKS != FIFO_DEPTH || BANK_ROWS < 2) begin : g_bank_check
    $error("tbx_pkt: %0d beats do not fill %0d banks", FIFO_DEPTH, BANKS);
  end

  // Queue read beats behind the stream register
  assign queue_push = rd_inflight_q;
  assign queue_pop  = (queue_count_q != '0) && (!out_valid_q || tready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (queue_push) begin
        queue_tail_q <= queue_next(queue_tail_q);
      end
      if (queue_pop) begin
        queue_head_q <= queue_next(queue_head_q);
      end
      queue_count_q <= queue_count_q + QUEUE_BITS'(queue_push) - QUEUE_BITS'(queue_pop);
    end
  end

  // Select by compare, because the bank and queue counts are not powers of two
  always_comb begin
    read_data = rd_top_q ? top_row_q[0] : bank_rdata[0];
    for (int unsigned bank = 1; bank < BANKS; bank++) begin
      if (rd_bank_q == BANK_BITS'(bank)) begin
        read_data = rd_top_q ? top_row_q[bank] : bank_rdata[bank];
      end
    end
  end

  always_comb begin
    head_data = queue_data_q[0];
    head_last = queue_last_q[0];
    for (int unsigned entry = 1; entry < QUEUE_DEPTH; entry++) begin
      if (queue_head_q == QUEUE_BITS'(entry)) begin
        head_data = queue_data_q[entry];
        head_last = queue_last_q[entry];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_data_q[queue_tail_q] <= read_data;
      queue_last_q[queue_tail_q] <= rd_last_q;
    end
  end

  // Load the stream register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      out_last_q    <= 1'b0;
      frame_event_q <= 1'b0;
    end else begin
      if (!out_valid_q || tready) begin
        out_valid_q <= queue_pop;
      end
      if (queue_pop) begin
        out_last_q <= head_last;
      end
      frame_event_q <= out_valid_q && tready && out_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      out_data_q <= head_data;
    end
  end

  always_comb begin
    axis.tdata  = out_data_q;
    axis.tkeep  = '1;
    axis.tlast  = out_last_q;
    axis.tvalid = out_valid_q;
  end

  assign frame_event = frame_event_q;

`ifndef SYNTHESIS
  // Gate the checks through a net of their own, so that lint sees rst_n as asynchronous only
  logic checks_off;
  assign checks_off = !rst_n;

  logic                       awaiting_q;
  logic [  TONE_INDEX_BITS:0] record_count_q;
  logic [BEAT_INDEX_BITS-1:0] out_beat_q;
  logic [BEAT_INDEX_BITS-1:0] written_q;
  logic                       accept;
  logic                       frame_end;
  logic [                1:0] format_order_q;
  logic [                1:0] format_count_q;
  logic [BEAT_INDEX_BITS-1:0] out_final;
  logic [BEAT_INDEX_BITS-1:0] written_final;

  assign accept = axis.tvalid && tready;
  assign frame_end = accept && axis.tlast;

  // Keep the formats of the frames between their header and their tlast, oldest in bit 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_order_q <= '0;
      format_count_q <= '0;
    end else begin
      case ({
        rec_first_q, frame_end
      })
        2'b10: begin
          format_order_q[format_count_q[0]] <= tracked;
          format_count_q <= format_count_q + 1'b1;
        end
        2'b01: begin
          format_order_q <= {1'b0, format_order_q[1]};
          format_count_q <= format_count_q - 1'b1;
        end
        2'b11: begin
          if (format_count_q == 2'd1) begin
            format_order_q <= {1'b0, tracked};
          end else begin
            format_order_q <= {tracked, format_order_q[1]};
          end
        end
        default: ;
      endcase
    end
  end

  assign out_final = format_order_q[0] ? BEAT_INDEX_BITS'(TRACKED_BEATS - 1)
                                       : BEAT_INDEX_BITS'(PLAIN_BEATS - 1);
  assign written_final = store_tracked_q ? BEAT_INDEX_BITS'(TRACKED_BEATS - 1)
                                         : BEAT_INDEX_BITS'(PLAIN_BEATS - 1);

  // Count the beats written of the frame in the store, the head beat being beat 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (wr_valid_q) begin
      written_q <= wr_head_q ? BEAT_INDEX_BITS'(1) : written_q + 1'b1;
    end
  end

  // Track the frame promised by the last take
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awaiting_q     <= 1'b0;
      record_count_q <= '0;
      out_beat_q     <= '0;
    end else begin
      if (frame_take) begin
        awaiting_q <= 1'b1;
      end else if (rec.valid && rec.last) begin
        awaiting_q <= 1'b0;
      end
      if (rec.valid) begin
        record_count_q <= rec.last ? '0 : record_count_q + 1'b1;
      end
      if (accept) begin
        out_beat_q <= axis.tlast ? '0 : out_beat_q + 1'b1;
      end
    end
  end

  // Stream rules
  a_tvalid_low_in_reset :
  assert property (@(posedge clk) checks_off |-> !axis.tvalid)
  else $error("tbx_pkt: tvalid high in reset");

  a_take_not_in_reset :
  assert property (@(posedge clk) checks_off |-> !frame_take)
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
    accept |-> format_count_q != '0 && (axis.tlast == (out_beat_q == out_final)))
  else
    $error(
        "tbx_pkt: tlast %0b on beat %0d of a frame of %0d",
        $sampled(axis.tlast),
        $sampled(out_beat_q),
        $sampled(out_final) + 1'b1
    );

  a_frame_beats_written :
  assert property (@(posedge clk) disable iff (checks_off)
    wr_valid_q && wr_trailer_q |-> written_q == written_final)
  else
    $error(
        "tbx_pkt: trailer after %0d beats in a frame of %0d",
        $sampled(written_q),
        $sampled(written_final) + 1'b1
    );

  a_formats_in_flight :
  assert property (@(posedge clk) disable iff (checks_off)
    format_count_q <= 2'd2 && !(rec_first_q && format_count_q == 2'd2 && !frame_end))
  else $error("tbx_pkt: more than two frames between header and tlast");

  a_frame_event :
  assert property (@(posedge clk) disable iff (checks_off) frame_event == $past(
      accept && axis.tlast
  ))
  else $error("tbx_pkt: frame event out of step with tlast");

  // FIFO levels
  a_no_overflow :
  assert property (@(posedge clk) disable iff (checks_off)
    wr_valid_q |-> stored_q < LEVEL_BITS'(FIFO_DEPTH))
  else $error("tbx_pkt: FIFO overflow");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (checks_off) rd_go |-> stored_q != '0)
  else $error("tbx_pkt: FIFO underflow");

  a_stored_within_reserved :
  assert property (@(posedge clk) disable iff (checks_off)
    stored_q <= reserved_q && reserved_q <= LEVEL_BITS'(FIFO_DEPTH))
  else $error("tbx_pkt: more beats stored than reserved");

  a_whole_reserve_at_header :
  assert property (@(posedge clk) disable iff (checks_off)
    rec_first_q |-> !frame_take && reserved_q == LEVEL_BITS'(FRAME_BEATS) && stored_q == '0)
  else $error("tbx_pkt: header met a partial reservation or an earlier frame in the store");

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (checks_off)
    queue_push |-> queue_count_q < QUEUE_BITS'(QUEUE_DEPTH))
  else $error("tbx_pkt: output queue overflow");

  // Take handshake
  a_take_with_ready_and_room :
  assert property (@(posedge clk) disable iff (checks_off)
    frame_take |-> frame_ready && !awaiting_q && reserved_q <= LEVEL_BITS'(ROOM_LIMIT))
  else $error("tbx_pkt: take without a ready frame or room");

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
      {rec.valid && rec.first, rec_first_q, pack_emit, trailer_valid_q}
  ))
  else $error("tbx_pkt: two beat sources in one cycle");

  a_fill_empty_at_frame_edges :
  assert property (@(posedge clk) disable iff (checks_off)
    (rec_first_q || trailer_valid_q) |-> fill_q == '0)
  else $error("tbx_pkt: records not aligned to beats");

  a_tail_beat_ends_records :
  assert property (@(posedge clk) disable iff (checks_off)
    rec_last_q |-> pack_emit && fill_q == (tracked ? FILL_BITS'(TRACKED_EMIT_FILL)
                                                    : FILL_BITS'(PLAIN_EMIT_FILL)))
  else $error("tbx_pkt: last record leaves a partial beat");
`endif

endmodule
