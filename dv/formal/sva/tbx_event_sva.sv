// Event store checks

module tbx_event_sva
  import tbx_pkg::*;
#(
    parameter int unsigned TONES = 64,
    parameter int unsigned EVENT_MAX = 16
) (
    input logic          clk,
    input logic          rst_n,
    input logic          drain_start,
    input frame_hdr_t    drain_hdr,
    input capture_cfg_t  cfg,
    input event_pair_t   event_pair,
    input logic          event_ready,
    input logic          event_take,
    input event_stream_t stream,
    input event_status_t status,
    input logic [5:0]    writes,
    input logic [5:0]    reads,
    input logic [5:0]    bank_states
);

  localparam int unsigned PAIRS = TONES / 2;
  localparam int unsigned READY_CYCLE = PAIRS + TRACK_LEAD;
  localparam int unsigned BANKS = 3;
  // The coincident bit of an event beat depends on marks that this checker does not model
  localparam logic [AXIS_BITS-1:0] COMPARED = ~(AXIS_BITS'(1) << 15);

  typedef logic [AXIS_BITS-1:0] beat_t;

  // Frame held in a bank, from its drain start to the end of its reading
  typedef struct {
    logic [SEQ_BITS-1:0] seq;
    logic                veto;
    int unsigned         lost;
    int unsigned         total;
    beat_t               events[$];
  } frame_t;

  function automatic beat_t event_beat(event_t value);
    return {
      value.baseline,
      value.area,
      value.peak,
      value.peak_pos,
      value.length,
      value.trigger_seq,
      1'b0,
      value.retuned,
      value.flagged,
      value.truncated,
      2'b00,
      value.tone
    };
  endfunction

  frame_t      held[$];
  frame_t      read_frame;
  frame_t      window;
  logic        reading;
  logic        filling;
  logic        window_frame;
  int unsigned drain_cycle;
  logic        drop_due;
  logic [1:0]  lost_due[2];
  int unsigned cursor;
  int unsigned skipped;
  int unsigned sent;

  logic        item;
  logic        finish;
  logic        allocate;
  logic        drop;
  int unsigned waiting;
  logic        match_any;
  int unsigned match_index;
  int unsigned cursor_end;
  int unsigned skipped_end;

  assign item     = stream.valid && !stream.head;
  assign finish   = stream.valid && stream.last;
  assign allocate = drain_start && drain_hdr.capture.on
      && (drain_hdr.capture.output_sel inside {OUTPUT_BOTH, OUTPUT_EVENTS});
  assign waiting  = held.size() - int'(filling);
  assign drop     = allocate && (held.size() + int'(reading) == BANKS);

  // Find the item among the kept events of the frame, first at or after the cursor
  always_comb begin
    match_any   = 1'b0;
    match_index = read_frame.events.size();
    for (int unsigned i = read_frame.events.size(); i > 0; i--) begin
      if ((read_frame.events[i-1] & COMPARED) == (stream.beat & COMPARED)) begin
        match_any = 1'b1;
        if (i > cursor) begin
          match_index = i - 1;
        end
      end
    end
    cursor_end  = item ? match_index + 1 : cursor;
    skipped_end = skipped + (item ? match_index - cursor : 0);
  end

  // Follow the window being drained and the frames held and read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held.delete();
      reading      <= 1'b0;
      filling      <= 1'b0;
      window_frame <= 1'b0;
      drain_cycle  <= 0;
      drop_due     <= 1'b0;
      lost_due[0]  <= '0;
      lost_due[1]  <= '0;
      cursor       <= 0;
      skipped      <= 0;
      sent         <= 0;
    end else begin
      automatic logic [1:0] lost_now = '0;

      drop_due <= drop;

      // Count the drain to t_r
      if (drain_start) begin
        drain_cycle  <= 1;
        window.seq   = drain_hdr.seq;
        window.veto  = cfg.veto;
        window.lost  = 0;
        window.total = 0;
        window.events.delete();
        window_frame <= allocate;
      end else if (drain_cycle != 0) begin
        drain_cycle <= (drain_cycle == READY_CYCLE) ? 0 : drain_cycle + 1;
      end

      // Keep the first EVENT_MAX events of the window in tone order
      if (event_pair.valid && event_pair.low_valid) begin
        if (window.total < EVENT_MAX) window.events.push_back(event_beat(event_pair.low));
        else lost_now = lost_now + 1'b1;
        window.total = window.total + 1;
      end
      if (event_pair.valid && event_pair.high_valid) begin
        if (window.total < EVENT_MAX) window.events.push_back(event_beat(event_pair.high));
        else lost_now = lost_now + 1'b1;
        window.total = window.total + 1;
      end
      window.lost = window.total - window.events.size();
      lost_due[0] <= lost_now;
      lost_due[1] <= lost_due[0];

      // Hand the taken frame to the reader, then drop the oldest frame not taken if no bank is free
      if (event_take) begin
        read_frame = held[0];
        held.pop_front();
        reading <= 1'b1;
        cursor  <= 0;
        skipped <= 0;
        sent    <= 0;
      end
      if (drop) begin
        held.pop_front();
      end
      if (allocate) begin
        held.push_back(window);
        filling <= 1'b1;
      end else if (filling) begin
        held[held.size()-1] = window;
        if (drain_cycle == READY_CYCLE) begin
          filling <= 1'b0;
        end
      end

      // Walk the kept events as the frame leaves, the vetoed ones skipped
      if (item && reading && !event_take) begin
        skipped <= skipped_end;
        cursor  <= cursor_end;
        sent    <= sent + 1;
      end
      if (finish) begin
        reading <= 1'b0;
      end
    end
  end

  // Bank b writes or reads through bits 2b and 2b + 1 and has its state in bits 2b + 1 to 2b
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    a_write_filling :
    assert property (@(posedge clk) disable iff (!rst_n) writes[2*b+:2] != '0 |-> bank_states[2*b+:2] == 2'd1)
    else $error("bank %0d written while not filling", b);

    a_read_reading :
    assert property (@(posedge clk) disable iff (!rst_n) reads[2*b+:2] != '0 |-> bank_states[2*b+:2] == 2'd3)
    else $error("bank %0d read while not being read", b);
  end

  a_offer_ready :
  assert property (@(posedge clk) disable iff (!rst_n) event_ready == ((waiting != 0) && !reading))
  else $error("event frame offered %0b with %0d frames waiting, reading %0b", $sampled(event_ready),
              $sampled(waiting), $sampled(reading));

  a_drop_counted :
  assert property (@(posedge clk) disable iff (!rst_n) status.drop == drop_due)
  else $error("drop counted %0b where the bank rule gives %0b", $sampled(status.drop), $sampled(drop_due));

  a_lost_counted :
  assert property (@(posedge clk) disable iff (!rst_n) status.lost == lost_due[1])
  else $error("%0d events counted lost where %0d fall beyond %0d", $sampled(status.lost), $sampled(lost_due[1]),
              EVENT_MAX);

  a_items_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) stream.valid |-> reading)
  else $error("event item outside a frame being read");

  a_head_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream.valid && stream.head |-> stream.hdr.hdr.seq == read_frame.seq)
  else $error("head of window %0d in the frame of window %0d", stream.hdr.hdr.seq, read_frame.seq);

  a_head_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream.valid && stream.head |-> 32'(stream.hdr.lost) == read_frame.lost
          && 32'(stream.hdr.events) + 32'(stream.hdr.vetoed) == read_frame.events.size()
          && (read_frame.veto || stream.hdr.vetoed == '0))
  else $error("head counts %0d sent, %0d vetoed, %0d lost where the window kept %0d and lost %0d",
              stream.hdr.events, stream.hdr.vetoed, stream.hdr.lost, read_frame.events.size(), read_frame.lost);

  a_item_own :
  assert property (@(posedge clk) disable iff (!rst_n) item |-> match_any)
  else $error("event item of tone %0d is no kept event of window %0d", stream.beat[9:0], read_frame.seq);

  a_event_once :
  assert property (@(posedge clk) disable iff (!rst_n) item |-> match_index < read_frame.events.size())
  else $error("event item of tone %0d in window %0d sent again or out of order", stream.beat[9:0], read_frame.seq);

  a_event_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      finish |-> skipped_end + (read_frame.events.size() - cursor_end) == 32'(stream.hdr.vetoed)
          && (read_frame.veto || skipped_end + (read_frame.events.size() - cursor_end) == 0))
  else $error("frame of window %0d ends with kept events neither sent nor counted vetoed", read_frame.seq);

  a_item_count :
  assert property (@(posedge clk) disable iff (!rst_n) finish |-> sent + int'(item) == 32'(stream.hdr.events))
  else $error("frame of window %0d sends %0d events where its head counts %0d", read_frame.seq,
              sent + int'(item), stream.hdr.events);

endmodule

bind tbx_event tbx_event_sva #(
    .TONES    (CFG.tones),
    .EVENT_MAX(CFG.event_max)
) u_event_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .drain_start(drain_start),
    .drain_hdr  (drain_hdr),
    .cfg        (cfg),
    .event_pair (event_pair),
    .event_ready(event_ready),
    .event_take (event_take),
    .stream     (stream),
    .status     (status),
    .writes     ({
      g_bank[2].g_half[1].fill_here, g_bank[2].g_half[0].fill_here,
      g_bank[1].g_half[1].fill_here, g_bank[1].g_half[0].fill_here,
      g_bank[0].g_half[1].fill_here, g_bank[0].g_half[0].fill_here
    }),
    .reads      ({
      g_bank[2].g_half[1].read_here, g_bank[2].g_half[0].read_here,
      g_bank[1].g_half[1].read_here, g_bank[1].g_half[0].read_here,
      g_bank[0].g_half[1].read_here, g_bank[0].g_half[0].read_here
    }),
    .bank_states({bank_state_q[2], bank_state_q[1], bank_state_q[0]})
);
