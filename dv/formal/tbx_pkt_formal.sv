// Frame builder proof harness

module tbx_pkt_formal
  import tbx_pkg::*;
#(
    parameter int unsigned TONES = 16,
    // Cycles from a take to the tlast of its frame with tready high
    parameter int unsigned FRAME_LIMIT = 8 + LAT_QMON + TONES + 10
) (
    input logic       clk,
    input logic       rst_n,
    input logic       frame_ready,
    input logic       records_go,
    input frame_hdr_t hdr_in,
    input logic [ACC_BITS-1:0] i_in,
    input logic [ACC_BITS-1:0] q_in,
    input logic [7:0] flags_in,
    input logic [RECORD_OFFSET_BITS-1:0] offset_in,
    input logic       tready,
    input logic       watch
);

  localparam cfg_t CFG = '{tones: TONES, taps: 8, delay_depth: 256, desc_depth: 4, event_max: 4};
  localparam int unsigned PLAIN_BEATS = frame_beats(TONES);
  localparam int unsigned TRACKED_BEATS = frame_beats_tracked(TONES);
  localparam int unsigned FRAME_BEATS = (TRACKED_BEATS > PLAIN_BEATS) ? TRACKED_BEATS : PLAIN_BEATS;
  localparam int unsigned BEAT_BITS = $clog2(FRAME_BEATS);
  localparam int unsigned TONE_BITS = $clog2(TONES);
  localparam int unsigned RECORD_LEAD = 8 + LAT_QMON;
  localparam int unsigned LEAD_BITS = $clog2(RECORD_LEAD + 1);
  localparam int unsigned LEVEL_BITS = $clog2(2 * FRAME_BEATS + 1);
  localparam int unsigned AGE_BITS = $clog2(FRAME_LIMIT + 2);

  rec_t                  rec;
  axis_t                 axis;
  logic                  frame_take;
  logic                  event_take;
  logic                  frame_event;
  logic                  started = 1'b0;
  logic                  accept;
  logic                  awaiting;
  logic [LEAD_BITS-1:0]  lead;
  logic                  sending;
  logic [TONE_BITS-1:0]  tone;
  frame_hdr_t            hdr_source;
  frame_hdr_t            hdr_held;
  logic [BEAT_BITS-1:0]  out_beat;
  logic [1:0]            frames_open;
  logic                  in_format;
  logic [1:0]            out_formats;
  logic [1:0]            formats_open;
  logic [BEAT_BITS-1:0]  in_final;
  logic [BEAT_BITS-1:0]  out_final;
  logic                  last_stall;
  axis_t                 last_axis;

  // Prove the window frame stream alone, with no event frame and no suppressed frame
  tbx_pkt #(
      .CFG(CFG)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_ready(frame_ready),
      .frame_hdr  ('0),
      .frame_take (frame_take),
      .rec        (rec),
      .event_ready(1'b0),
      .event_seq  ('0),
      .event_take (event_take),
      .event_in   ('0),
      .axis       (axis),
      .tready     (tready),
      .frame_event(frame_event)
  );

  assign accept = axis.tvalid && tready;

  // Reset once at the start
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

`ifdef CHECK_BOUND
  // Keep the sink ready
  always_comb assume (tready);
`endif


  // Send the records of a taken frame, 1 to 18 cycles after the take
  tbx_record_pacer #(
      .TONES      (TONES),
      .RECORD_LEAD(RECORD_LEAD)
  ) u_pacer (
      .clk     (clk),
      .rst_n   (rst_n),
      .take    (frame_take),
      .go      (records_go),
      .awaiting(awaiting),
      .lead    (lead),
      .sending (sending),
      .tone    (tone)
  );

  // Keep every frame a window frame
  always_comb begin
    hdr_source = hdr_in;
    hdr_source.capture = '0;
  end

  always_ff @(posedge clk) begin
    if (sending && tone == '0) begin
      hdr_held <= hdr_source;
    end
  end

  assign rec = '{
          valid: sending,
          first: sending && tone == '0,
          last: sending && tone == TONE_BITS'(TONES - 1),
          hdr: (tone == '0) ? hdr_source : hdr_held,
          i: i_in,
          q: q_in,
          flags: flags_in,
          offset: offset_in,
          pulse: 1'b0
      };

  // Last beat index of a frame of each format
  function automatic logic [BEAT_BITS-1:0] final_beat(logic format);
    return format ? BEAT_BITS'(TRACKED_BEATS - 1) : BEAT_BITS'(PLAIN_BEATS - 1);
  endfunction

  // Note the format of the frame being written, from its first record
  // The frame before it has left the store by then, because a take waits for its last read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_format <= 1'b0;
    end else if (rec.valid && rec.first) begin
      in_format <= rec.hdr.format;
    end
  end

  // Queue the formats of the frames between their first record and their tlast, oldest in bit 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_formats  <= '0;
      formats_open <= '0;
    end else begin
      case ({rec.valid && rec.first, accept && axis.tlast})
        2'b10: begin
          out_formats[formats_open[0]] <= rec.hdr.format;
          formats_open <= formats_open + 1'b1;
        end
        2'b01: begin
          out_formats  <= {1'b0, out_formats[1]};
          formats_open <= formats_open - 1'b1;
        end
        2'b11: begin
          out_formats <= (formats_open == 2'd1) ? {1'b0, rec.hdr.format}
                                                : {rec.hdr.format, out_formats[1]};
        end
        default: ;
      endcase
    end
  end

  assign in_final  = final_beat(in_format);
  assign out_final = final_beat(out_formats[0]);

  // Count beats of the frame on the stream and frames owed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_beat    <= '0;
      frames_open <= '0;
      last_stall  <= 1'b0;
    end else begin
      if (accept) begin
        out_beat <= axis.tlast ? '0 : out_beat + 1'b1;
      end
      frames_open <= frames_open + 2'(frame_take) - 2'(accept && axis.tlast);
      last_stall  <= axis.tvalid && !tready;
    end
  end

  always_ff @(posedge clk) last_axis <= axis;

`ifdef CHECK_ORDER
  // Follow one beat, chosen by the solver, from the frame store input to the stream
  // Only the low byte is compared, because every bit takes the same path and the CRC in the top
  // bits would only slow the solver.
  logic [LEVEL_BITS-1:0] in_flight;
  logic                  armed;
  logic                  seen;
  logic [7:0]            watched_data;
  logic                  watched_last;
  logic [LEVEL_BITS-1:0] ahead;
  logic [BEAT_BITS-1:0]  in_beat;
  logic                  written;

  assign written = dut.wr_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
      in_beat   <= '0;
      armed     <= 1'b0;
      seen      <= 1'b0;
      ahead     <= '0;
    end else begin
      in_flight <= in_flight + LEVEL_BITS'(written) - LEVEL_BITS'(accept);
      if (written) begin
        in_beat <= (in_beat == in_final) ? '0 : in_beat + 1'b1;
      end
      if (!armed && !seen && written && watch) begin
        armed <= 1'b1;
        ahead <= in_flight - LEVEL_BITS'(accept);
      end else if (armed && accept) begin
        if (ahead == '0) begin
          armed <= 1'b0;
          seen  <= 1'b1;
        end else begin
          ahead <= ahead - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!armed && !seen && written && watch) begin
      watched_data <= dut.wr_data_q[7:0];
      watched_last <= in_beat == in_final;
    end
  end
`endif

`ifdef CHECK_BOUND
  // Age of one taken frame, chosen by the solver, until its tlast
  logic                armed;
  logic [1:0]          behind;
  logic [AGE_BITS-1:0] age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed  <= 1'b0;
      behind <= '0;
      age    <= '0;
    end else if (!armed && frame_take && watch) begin
      armed  <= 1'b1;
      behind <= frames_open - 2'(accept && axis.tlast);
      age    <= '0;
    end else if (armed) begin
      if (age != '1) begin
        age <= age + 1'b1;
      end
      if (accept && axis.tlast) begin
        if (behind == '0) begin
          armed <= 1'b0;
        end else begin
          behind <= behind - 1'b1;
        end
      end
    end
  end
`endif

`ifdef CHECK_REACH
  // Send each frame as early as the unit allows, so that the search only picks the formats
  always_comb assume (tready && frame_ready && records_go);

  // Note the formats of the frames already finished
  logic plain_done;
  logic tracked_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plain_done   <= 1'b0;
      tracked_done <= 1'b0;
    end else if (accept && axis.tlast) begin
      plain_done   <= plain_done || !out_formats[0];
      tracked_done <= tracked_done || out_formats[0];
    end
  end

  always_comb begin
    if (rst_n) begin
      c_tracked_after_plain : cover (accept && axis.tlast && out_formats[0] && plain_done);
      c_plain_after_tracked : cover (accept && axis.tlast && !out_formats[0] && tracked_done);
    end
  end
`endif

`ifdef HELPERS
  // Follow the frame being written, from its first record to its trailer
  // The trailer is written TONES + 5 cycles after the first record, and the step then rests.
  localparam int unsigned WRITE_IDLE = TONES + 6;
  localparam int unsigned STEP_BITS = $clog2(WRITE_IDLE + 1);
  localparam int unsigned PIPE_BITS = 3;
  localparam int unsigned SLOTS = FRAME_BEATS;
  localparam int unsigned BANKS = 3;
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned PLAIN_RECORD_BYTES = 9;
  localparam int unsigned TRACKED_RECORD_BYTES = 12;

  logic [STEP_BITS-1:0]   write_step;
  logic                   framed;
  logic [PIPE_BITS-1:0]   pipe;
  logic                   take_open;
  logic                   current_open;
  logic [LEVEL_BITS-1:0]  current_length;
  logic [LEVEL_BITS-1:0]  head_length;
  logic [LEVEL_BITS-1:0]  current_read;
  logic [LEVEL_BITS-1:0]  older_beats;
  logic [LEVEL_BITS-1:0]  stored;
  logic [LEVEL_BITS-1:0]  reserved;
  logic [BEAT_BITS-1:0]   read_beat;
  logic [1:0]             queue_count;
  logic [1:0]             queue_head;
  int unsigned            wr_index;
  int unsigned            rd_index;
  logic [PIPE_BITS:0]     pipe_last;
  logic [PIPE_BITS:0]     pipe_expect;

  // Bytes held by the record packer before the record of a write step
  function automatic int unsigned fill_before(logic [STEP_BITS-1:0] step, logic format);
    int unsigned records;
    records = (step == '0 || step > STEP_BITS'(TONES)) ? 0 : 32'(step) - 1;
    return (records * (format ? TRACKED_RECORD_BYTES : PLAIN_RECORD_BYTES)) % AXIS_BYTES;
  endfunction

  // Beats written before a write step: the two head beats, the full beats of records, the trailer
  function automatic int unsigned beats_written(logic [STEP_BITS-1:0] step, logic format);
    int unsigned count;
    int unsigned record_bytes;
    record_bytes = format ? TRACKED_RECORD_BYTES : PLAIN_RECORD_BYTES;
    count = 0;
    for (int unsigned s = 1; s < WRITE_IDLE; s++) begin
      if (s < 32'(step)) begin
        if (s <= 2 || s == WRITE_IDLE - 1) begin
          count++;
        end else if (s <= TONES + 1
            && fill_before(STEP_BITS'(s - 1), format) >= AXIS_BYTES - record_bytes) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  function automatic logic [LEVEL_BITS-1:0] beats_of(logic format);
    return format ? LEVEL_BITS'(TRACKED_BEATS) : LEVEL_BITS'(PLAIN_BEATS);
  endfunction

  // Count the write steps and the beats between the frame store and the stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_step <= STEP_BITS'(WRITE_IDLE);
      framed     <= 1'b0;
      pipe       <= '0;
    end else begin
      if (rec.valid && rec.first) begin
        write_step <= STEP_BITS'(1);
        framed     <= 1'b1;
      end else if (write_step != STEP_BITS'(WRITE_IDLE)) begin
        write_step <= write_step + 1'b1;
      end
      pipe <= pipe + PIPE_BITS'(dut.rd_go) - PIPE_BITS'(accept);
    end
  end

  assign stored         = dut.stored_q;
  assign reserved       = dut.reserved_q;
  assign read_beat      = dut.u_fifo.rd_beat_q;
  assign queue_count    = dut.u_fifo.queue_count_q;
  assign queue_head     = dut.u_fifo.queue_head_q;
  assign wr_index       = 32'(dut.u_fifo.wr_slot_q.row) * BANKS + 32'(dut.u_fifo.wr_slot_q.bank);
  assign rd_index       = 32'(dut.u_fifo.rd_slot_q.row) * BANKS + 32'(dut.u_fifo.rd_slot_q.bank);
  assign take_open      = awaiting && (!sending || tone == '0);
  assign current_open   = framed && !take_open;
  assign current_length = beats_of(in_format);
  assign head_length    = beats_of(out_formats[0]);
  assign current_read   = (reserved == '0) ? current_length : LEVEL_BITS'(read_beat);
  assign older_beats    = (formats_open == 2'd2) ? head_length : '0;

  // Gather the last bits of the beats between the frame store and the stream, oldest first
  always_comb begin
    logic [1:0]         entry;
    logic [PIPE_BITS-1:0] place;
    pipe_last = '0;
    place     = '0;
    if (dut.u_fifo.out_valid_q) begin
      pipe_last[0] = dut.u_fifo.out_last_q;
      place        = PIPE_BITS'(1);
    end
    for (int unsigned j = 0; j < QUEUE_DEPTH; j++) begin
      entry = 2'((32'(queue_head) + j) % QUEUE_DEPTH);
      if (j < 32'(queue_count)) begin
        pipe_last[place] = dut.u_fifo.queue_last_q[entry];
        place            = place + 1'b1;
      end
    end
    if (dut.u_fifo.rd_inflight_q) begin
      pipe_last[place] = dut.u_fifo.rd_last_q;
    end
    for (int unsigned place_index = 0; place_index <= QUEUE_DEPTH; place_index++) begin
      pipe_expect[place_index] = place_index < 32'(pipe)
          && 32'(out_beat) + place_index == 32'(head_length) - 1;
    end
  end

  // Helpers for the induction
  always_comb begin
    if (rst_n) begin
      p_pending_follows : assert (dut.records_pending_q == awaiting && (!sending || awaiting));
      p_lead_range : assert (!(awaiting && !sending)
          || (lead != '0 && lead <= LEAD_BITS'(RECORD_LEAD)));
      p_step_follows : assert (sending ? (tone == '0 ? write_step == STEP_BITS'(WRITE_IDLE)
                                                     : write_step == STEP_BITS'(tone))
                                       : write_step >= STEP_BITS'(TONES));
      p_step_range : assert (write_step != '0 && write_step <= STEP_BITS'(WRITE_IDLE));
      p_idle_at_take : assert (!take_open || write_step == STEP_BITS'(WRITE_IDLE));
      p_framed : assert (framed || (write_step == STEP_BITS'(WRITE_IDLE) && formats_open == '0));
      p_fill_follows : assert (32'(dut.fill_q) == fill_before(write_step, in_format));
      p_format_held : assert (!(sending && tone != '0) || hdr_held.format == in_format);
      p_format_taken : assert (!(write_step != '0 && write_step <= STEP_BITS'(TONES))
          || dut.rec_q.hdr.format == in_format);
      p_final_follows : assert (!framed || write_step == STEP_BITS'(1)
          || dut.frame_final_q == in_final);
      p_take_allowed : assert (!dut.take_allowed_q || reserved == '0);
      p_slots_legal : assert (32'(dut.u_fifo.wr_slot_q.bank) < BANKS
          && 32'(dut.u_fifo.rd_slot_q.bank) < BANKS && wr_index < SLOTS && rd_index < SLOTS);
      p_slot_gap : assert ((wr_index + SLOTS - rd_index) % SLOTS == 32'(stored) % SLOTS);
      p_queue_legal : assert (32'(queue_head) < QUEUE_DEPTH
          && 32'(dut.u_fifo.queue_tail_q) < QUEUE_DEPTH && 32'(queue_count) <= QUEUE_DEPTH
          && (32'(dut.u_fifo.queue_tail_q) + QUEUE_DEPTH - 32'(queue_head)) % QUEUE_DEPTH
              == 32'(queue_count) % QUEUE_DEPTH
          && 32'(queue_count) + 32'(dut.u_fifo.rd_inflight_q) <= QUEUE_DEPTH);
      p_pipe_count : assert (pipe == PIPE_BITS'(dut.u_fifo.out_valid_q) + PIPE_BITS'(queue_count)
          + PIPE_BITS'(dut.u_fifo.rd_inflight_q));
      p_pipe_last : assert (pipe_last == pipe_expect);
      p_frames_follow : assert (frames_open == formats_open + 2'(take_open)
          && formats_open <= 2'd2);
      p_out_beat_range : assert (formats_open == '0 ? out_beat == '0
                                                    : 32'(out_beat) < 32'(head_length));
      p_formats_follow : assert (!(current_open && formats_open != '0)
          || out_formats[formats_open-1'b1] == in_format);
      p_formats_top : assert (formats_open == 2'd2 || out_formats[1] == 1'b0);
      p_empty : assert (formats_open != '0 || (pipe == '0 && stored == '0));
      p_take_open : assert (!take_open || (reserved == LEVEL_BITS'(FRAME_BEATS) && stored == '0
          && read_beat == '0 && formats_open <= 2'd1
          && 32'(out_beat) + 32'(pipe) == (formats_open == 2'd1 ? 32'(head_length) : 0)));
      p_current_read : assert (!(current_open && formats_open != '0)
          || 32'(out_beat) + 32'(pipe) == 32'(older_beats) + 32'(current_read));
      p_closed : assert (take_open || formats_open != '0
          || (reserved == '0 && read_beat == '0 && stored == '0 && pipe == '0));
      p_reserved_follows : assert (!current_open || (reserved == '0
          ? (stored == '0 && read_beat == '0 && write_step == STEP_BITS'(WRITE_IDLE))
          : (32'(reserved) == (write_step == STEP_BITS'(1) ? FRAME_BEATS : 32'(current_length))
                - 32'(read_beat)
              && 32'(stored) + 32'(read_beat) == beats_written(write_step, in_format))));
      p_idle : assert (framed || (reserved == (take_open ? LEVEL_BITS'(FRAME_BEATS) : '0)
          && stored == '0 && read_beat == '0 && pipe == '0));
    end
  end

`ifdef CHECK_ORDER
  // Find the watched beat, in the stream register, the queue, the read in flight or the store
  localparam int unsigned TOP_ROW = SLOTS / BANKS - 1;

  logic [PIPE_BITS:0][7:0] pipe_data;
  logic [7:0]              watched_now;
  logic                    watched_last_now;
  int unsigned             store_offset;
  int unsigned             watched_slot;
  int unsigned             watched_bank;
  int unsigned             watched_row;
  logic [7:0]              read_now;
  logic [7:0]              store_low     [BANKS][TOP_ROW];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_store_low
    for (genvar row = 0; row < TOP_ROW; row++) begin : g_row
      assign store_low[bank][row] = dut.u_fifo.g_bank[bank].u_ram.g_flops.mem[row][7:0];
    end
  end

  always_comb begin
    logic [1:0]           entry;
    logic [PIPE_BITS-1:0] place;
    read_now = dut.u_fifo.read_data[7:0];
    pipe_data = '0;
    place     = '0;
    if (dut.u_fifo.out_valid_q) begin
      pipe_data[0] = dut.u_fifo.out_data_q[7:0];
      place        = PIPE_BITS'(1);
    end
    for (int unsigned j = 0; j < QUEUE_DEPTH; j++) begin
      entry = 2'((32'(queue_head) + j) % QUEUE_DEPTH);
      if (j < 32'(queue_count)) begin
        pipe_data[place] = dut.u_fifo.queue_data_q[entry][7:0];
        place            = place + 1'b1;
      end
    end
    if (dut.u_fifo.rd_inflight_q) begin
      pipe_data[place] = read_now;
    end
  end

  // Place the watched beat in the store by compares, because a divide slows the solver far more
  assign store_offset = 32'(ahead) - 32'(pipe);
  assign watched_slot = (rd_index + store_offset >= SLOTS) ? rd_index + store_offset - SLOTS
                                                            : rd_index + store_offset;

  always_comb begin
    watched_bank = 0;
    watched_row  = 0;
    for (int unsigned row = 0; row <= TOP_ROW; row++) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (watched_slot == row * BANKS + bank) begin
          watched_bank = bank;
          watched_row  = row;
        end
      end
    end
  end

  always_comb begin
    if (32'(ahead) < 32'(pipe)) begin
      watched_now      = pipe_data[ahead[PIPE_BITS:0]];
      watched_last_now = pipe_last[ahead[PIPE_BITS:0]];
    end else begin
      watched_now = (watched_row == TOP_ROW) ? dut.u_fifo.top_row_q[watched_bank][7:0]
                                              : store_low[watched_bank][watched_row];
      watched_last_now = 32'(read_beat) + store_offset == 32'(dut.frame_final_q);
    end
  end

  always_comb begin
    if (rst_n) begin
      p_in_flight_follows : assert (32'(in_flight) == 32'(stored) + 32'(pipe));
      p_in_beat_follows : assert (32'(in_beat)
          == (beats_written(write_step, in_format) == 32'(current_length)
              ? 0 : beats_written(write_step, in_format)));
      p_watched_held : assert (!armed || (watched_now == watched_data
          && watched_last_now == watched_last));
    end
  end
`endif
`endif

  // Properties
  always_comb begin
    if (rst_n) begin
`ifdef CHECK_ORDER
      p_beat_kept : assert (!armed || ahead < in_flight);
      p_beat_order : assert (!(armed && ahead == '0 && accept) || axis.tdata[7:0] == watched_data);
      p_beat_last : assert (!(armed && ahead == '0 && accept) || axis.tlast == watched_last);
`elsif CHECK_BOUND
      p_frame_bound : assert (!armed || age < AGE_BITS'(FRAME_LIMIT));
`elsif CHECK_HELD
      p_held_valid : assert (!last_stall || axis.tvalid);
      p_held_beat : assert (!last_stall || (axis.tdata == last_axis.tdata && axis.tlast == last_axis.tlast));
`else
      p_frame_whole : assert (!accept || (formats_open != '0 && axis.tlast == (out_beat == out_final)));
      p_beat_owed : assert (!accept || frames_open != '0);
      p_frames_owed : assert (frames_open <= 2'd2);
      p_take_after_records : assert (!frame_take || !awaiting);
      p_store_room : assert (!dut.wr_valid_q || 32'(dut.stored_q) < 32'(in_final) + 1);
`endif
    end
  end

endmodule
