// Frame builder proof harness with both frame kinds

module tbx_pkt_kinds_formal
  import tbx_pkg::*;
#(
    parameter int unsigned TONES = 16,
    parameter int unsigned EVENT_MAX = 4
) (
    input logic        clk,
    input logic        rst_n,
    input logic        window_go,
    input logic        window_kept,
    input output_sel_e output_sel,
    input logic        records_go,
    input logic        event_add,
    input logic        head_go,
    input logic        item_go,
    input logic [2:0]  event_count,
    input logic        take_go,
    input logic        tready
);

  localparam cfg_t CFG = '{
      tones: TONES,
      taps: CFG_SMALL.taps,
      delay_depth: CFG_SMALL.delay_depth,
      desc_depth: CFG_SMALL.desc_depth,
      event_max: EVENT_MAX
  };
  localparam int unsigned PLAIN_BEATS = frame_beats(TONES);
  localparam int unsigned BEAT_BITS = $clog2(PLAIN_BEATS);
  localparam int unsigned TONE_BITS = $clog2(TONES);
  localparam int unsigned RECORD_LEAD = 8 + LAT_QMON;
  localparam int unsigned LEAD_BITS = $clog2(RECORD_LEAD + 1);
  localparam int unsigned BANKS = 3;
  // Sequence numbers wrap at 16 windows, kept in the top bits so that the unit's 32-bit
  // differences wrap with them
  localparam int unsigned WRAP_BITS = 4;
  localparam int unsigned WRAP_SHIFT = SEQ_BITS - WRAP_BITS;
  localparam logic [WRAP_BITS-1:0] SPAN_LIMIT = WRAP_BITS'(6);
  localparam logic [7:0] EVENT_FORMAT = 8'd2;

  typedef logic [WRAP_BITS-1:0] wrap_t;

  // Frame of either kind, as the harness follows it
  typedef struct packed {
    logic       kind_event;
    wrap_t      seq;
    logic [2:0] events;
  } frame_id_t;

  logic          started = 1'b0;
  logic          frame_ready;
  frame_hdr_t    frame_hdr;
  logic          frame_take;
  rec_t          rec;
  logic          event_ready;
  logic [SEQ_BITS-1:0] event_seq;
  logic          event_take;
  event_stream_t event_in;
  axis_t         axis;
  logic          frame_event;

  tbx_pkt #(
      .CFG(CFG)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_ready(frame_ready),
      .frame_hdr  (frame_hdr),
      .frame_take (frame_take),
      .rec        (rec),
      .event_ready(event_ready),
      .event_seq  (event_seq),
      .event_take (event_take),
      .event_in   (event_in),
      .axis       (axis),
      .tready     (tready),
      .frame_event(frame_event)
  );

  // Reset once at the start
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  // Keep the output select legal and the event count within E_max
  always_comb assume (output_sel != output_sel_e'(2'd3));
  always_comb assume (32'(event_count) <= EVENT_MAX);

  function automatic logic [SEQ_BITS-1:0] full_seq(wrap_t seq);
    return {seq, WRAP_SHIFT'(0)};
  endfunction

  // Windows in sequence, the newest first
  wrap_t       made;
  wrap_t       oldest;
  logic        produce;
  logic        window_waiting;
  wrap_t       window_seq;
  output_sel_e window_sel;
  logic        event_open;
  logic        span_ok;

  assign produce = window_go && span_ok;

  // Offer each new window frame in place of a waiting one, or drop it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      made           <= '0;
      window_waiting <= 1'b0;
      window_seq     <= '0;
      window_sel     <= OUTPUT_WINDOWS;
      event_open     <= 1'b0;
    end else begin
      if (frame_take) begin
        window_waiting <= 1'b0;
      end
      if (produce) begin
        made       <= made + 1'b1;
        event_open <= output_sel != OUTPUT_WINDOWS;
        if (window_kept) begin
          window_waiting <= 1'b1;
          window_seq     <= made;
          window_sel     <= output_sel;
        end
      end else if (event_add) begin
        event_open <= 1'b0;
      end
    end
  end

  assign frame_ready = window_waiting;

  always_comb begin
    frame_hdr                    = '0;
    frame_hdr.seq                = full_seq(window_seq);
    frame_hdr.capture.on         = window_sel != OUTPUT_WINDOWS;
    frame_hdr.capture.output_sel = window_sel;
  end

  // Send the records of a taken window frame, 1 to 18 cycles after the take
  logic                 awaiting;
  logic [LEAD_BITS-1:0] lead;
  logic                 sending;
  logic [TONE_BITS-1:0] tone;
  frame_hdr_t           hdr_taken;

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

  always_ff @(posedge clk) begin
    if (frame_take) begin
      hdr_taken <= frame_hdr;
    end
  end

  always_comb begin
    rec       = '0;
    rec.valid = sending;
    rec.first = sending && (tone == '0);
    rec.last  = sending && (tone == TONE_BITS'(TONES - 1));
    rec.hdr   = hdr_taken;
  end

  // Hold the event frames as the event store does, in three banks, the oldest offered
  // A new frame comes only for the newest window, before the next window. When every bank is
  // busy, it drops the oldest frame not taken.
  wrap_t      stored_seq [BANKS];
  logic [1:0] stored;
  logic       reading;
  wrap_t      read_seq;
  logic       add;
  logic       full;
  logic       head_sent;
  logic       head_last;
  logic [2:0] read_count;
  logic [2:0] items_left;
  logic       head;
  logic       item;

  assign add         = event_add && event_open && !produce;
  assign event_ready = (stored != '0) && !reading;
  assign event_seq   = full_seq(stored_seq[0]);
  assign full        = 3'(stored) - 3'(event_take) + 3'(reading || event_take) == 3'd3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored  <= '0;
      reading    <= 1'b0;
      read_seq   <= '0;
      read_count <= '0;
      for (int b = 0; b < BANKS; b++) begin
        stored_seq[b] <= '0;
      end
    end else begin
      case ({event_take, add && full})
        2'b10, 2'b01: begin
          stored_seq[0] <= stored_seq[1];
          stored_seq[1] <= stored_seq[2];
        end
        2'b11: begin
          stored_seq[0] <= stored_seq[2];
        end
        default: ;
      endcase
      if (add) begin
        stored_seq[2'(stored) - 2'(event_take) - 2'(full)] <= made - 1'b1;
      end
      stored <= stored - 2'(event_take) + 2'(add) - 2'(add && full);
      if (event_take) begin
        reading    <= 1'b1;
        read_seq   <= stored_seq[0];
        read_count <= event_count;
      end else if (event_in.valid && event_in.last) begin
        reading <= 1'b0;
      end
    end
  end

  // Send the head of the frame taken and its events, one a cycle at most after a gap
  assign head = reading && !head_sent && head_go;
  assign item = reading && head_sent && !head_last && (items_left != '0) && item_go;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_sent  <= 1'b0;
      head_last  <= 1'b0;
      items_left <= '0;
    end else begin
      head_last <= head;
      if (event_take) begin
        head_sent <= 1'b0;
      end else if (head) begin
        head_sent  <= 1'b1;
        items_left <= read_count;
      end else if (item) begin
        items_left <= items_left - 1'b1;
      end
    end
  end

  always_comb begin
    event_in                = '0;
    event_in.valid          = head || item;
    event_in.head           = head;
    event_in.last           = head ? (read_count == '0) : (items_left == 3'd1);
    event_in.hdr.hdr.seq    = full_seq(read_seq);
    event_in.hdr.events     = EVENT_COUNT_BITS'(read_count);
  end

  // Keep the windows that wait or leave within the wrap of the sequence numbers
  logic       taken_any;
  frame_id_t  last_taken;

  assign oldest = last_taken.seq;

  // Produce a window only while every frame that waits or leaves is fewer than SPAN_LIMIT behind it
  always_comb begin
    span_ok = wrap_t'(made - oldest) < SPAN_LIMIT;
    if (window_waiting && wrap_t'(made - window_seq) >= SPAN_LIMIT) begin
      span_ok = 1'b0;
    end
    for (int b = 0; b < BANKS; b++) begin
      if (2'(b) < stored && wrap_t'(made - stored_seq[b]) >= SPAN_LIMIT) begin
        span_ok = 1'b0;
      end
    end
  end

  // Queue the frames taken into the frame store, oldest first
  // Three can be owed, because a short event frame can leave the store while the last beats of the
  // frame before it still wait for tready.
  localparam int unsigned OWED_DEPTH = 3;

  logic      store_take;
  frame_id_t take_id;
  frame_id_t owed [OWED_DEPTH];
  logic [1:0] owed_count;
  logic [1:0] owed_kept;
  logic      accept;
  logic      frame_end;

  assign store_take = event_take || (frame_take && (frame_hdr.capture.output_sel != OUTPUT_EVENTS));
  assign take_id    = event_take ? '{kind_event: 1'b1, seq: stored_seq[0], events: event_count}
                                 : '{kind_event: 1'b0, seq: window_seq, events: '0};
  assign accept     = axis.tvalid && tready;
  assign frame_end  = accept && axis.tlast;
  assign owed_kept  = owed_count - 2'(frame_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_any  <= 1'b0;
      last_taken <= '0;
      owed_count <= '0;
      for (int i = 0; i < OWED_DEPTH; i++) begin
        owed[i] <= '0;
      end
    end else begin
      if (store_take) begin
        taken_any  <= 1'b1;
        last_taken <= take_id;
      end
      if (frame_end) begin
        owed[0] <= owed[1];
        owed[1] <= owed[2];
      end
      if (store_take) begin
        owed[owed_kept] <= take_id;
      end
      owed_count <= owed_kept + 2'(store_take);
    end
  end

  // Follow the beats of the frame on the stream
  logic [BEAT_BITS-1:0] out_beat;
  logic [BEAT_BITS-1:0] out_final;
  logic                 final_known;
  frame_id_t            out_id;

  assign out_id = owed[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_beat    <= '0;
      out_final   <= '0;
      final_known <= 1'b0;
    end else if (accept) begin
      out_beat <= axis.tlast ? '0 : out_beat + 1'b1;
      if (axis.tlast) begin
        final_known <= 1'b0;
      end else if (out_beat == BEAT_BITS'(1)) begin
        final_known <= 1'b1;
        out_final   <= out_id.kind_event ? BEAT_BITS'(out_id.events) + BEAT_BITS'(2)
                                         : BEAT_BITS'(PLAIN_BEATS - 1);
      end
    end
  end

  // Whether a frame goes after another: a later window, or the event frame of the same window
  function automatic logic in_order(frame_id_t earlier, frame_id_t later);
    wrap_t step;
    step = later.seq - earlier.seq;
    return (step != '0 && !step[WRAP_BITS-1]) || (step == '0 && !earlier.kind_event && later.kind_event);
  endfunction

`ifdef CHECK_REACH
  // Reach the choices that the order rests on
  logic event_offer_moved;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_offer_moved <= 1'b0;
    end else if (add && full && !event_take && stored != '0 && window_waiting) begin
      event_offer_moved <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_window_then_own_event : cover (store_take && event_take && taken_any && !last_taken.kind_event
          && last_taken.seq == stored_seq[0]);
      c_event_then_later_window : cover (store_take && !event_take && taken_any && last_taken.kind_event
          && last_taken.seq != window_seq);
      c_suppressed_during_event : cover (frame_take && window_sel == OUTPUT_EVENTS && reading);
      c_take_after_moved_offer : cover (store_take && event_offer_moved);
      c_three_owed : cover (owed_count == 2'd3);
    end
  end
`else
  // Properties
  always_comb begin
    if (rst_n) begin
`ifdef CHECK_CHOICE
      p_window_span : assert (!window_waiting
          || (wrap_t'(made - window_seq) != '0 && wrap_t'(made - window_seq) <= SPAN_LIMIT));
      p_event_span : assert ((stored < 2'd1
          || (wrap_t'(made - stored_seq[0]) != '0 && wrap_t'(made - stored_seq[0]) <= SPAN_LIMIT))
          && (stored < 2'd2
          || (wrap_t'(made - stored_seq[1]) != '0 && wrap_t'(made - stored_seq[1]) <= SPAN_LIMIT))
          && (stored < 2'd3
          || (wrap_t'(made - stored_seq[2]) != '0 && wrap_t'(made - stored_seq[2]) <= SPAN_LIMIT)));
      p_window_choice : assert (!(store_take && !event_take && event_ready)
          || in_order('{kind_event: 1'b0, seq: window_seq, events: '0},
                      '{kind_event: 1'b1, seq: stored_seq[0], events: '0}));
      p_event_choice : assert (!(event_take && window_waiting && window_sel != OUTPUT_EVENTS)
          || in_order('{kind_event: 1'b1, seq: stored_seq[0], events: '0},
                      '{kind_event: 1'b0, seq: window_seq, events: '0}));
`elsif CHECK_ORDER
      p_take_order : assert (!(store_take && taken_any) || in_order(last_taken, take_id));
`endif
`ifdef CHECK_STREAM
      p_beat_owed : assert (!accept || (owed_count != '0));
      p_owed_room : assert (!store_take || owed_kept != 2'(OWED_DEPTH));
      p_frame_whole : assert (!accept || (axis.tlast == (final_known && out_beat == out_final)));
      p_head_seq : assert (!(accept && out_beat == '0)
          || (axis.tdata[SEQ_BITS-1:WRAP_SHIFT] == out_id.seq));
      p_head_kind : assert (!(accept && out_beat == BEAT_BITS'(1))
          || ((axis.tdata[47:40] == EVENT_FORMAT) == out_id.kind_event));
`endif
    end
  end
`endif

endmodule
