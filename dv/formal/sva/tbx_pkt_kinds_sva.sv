// Frame builder checks of the two frame kinds

module tbx_pkt_kinds_sva
  import tbx_pkg::*;
#(
    parameter int unsigned TONES = 64
) (
    input logic          clk,
    input logic          rst_n,
    input logic          frame_ready,
    input logic          frame_take,
    input frame_hdr_t    frame_hdr,
    input rec_t          rec,
    input logic          event_ready,
    input logic          event_take,
    input logic [SEQ_BITS-1:0] event_seq,
    input event_stream_t event_in,
    input axis_t         axis,
    input logic          tready
);

  localparam int unsigned PLAIN_BEATS = frame_beats(TONES);
  localparam int unsigned TRACKED_BEATS = frame_beats_tracked(TONES);
  localparam logic [7:0] EVENT_FORMAT = 8'd2;

  // Frame taken into the frame store, as this checker follows it
  typedef struct {
    logic                kind_event;
    logic [SEQ_BITS-1:0] seq;
    int unsigned         beats;
  } frame_id_t;

  frame_id_t   owed[$];
  frame_id_t   last_taken;
  logic        taken_any;
  logic        store_take;
  frame_id_t   take_id;
  logic        accept;
  int unsigned out_beat;
  logic        window_owed;
  logic        event_owed;

  assign accept     = axis.tvalid && tready;
  assign store_take = event_take || (frame_take && (frame_hdr.capture.output_sel != OUTPUT_EVENTS));

  always_comb begin
    take_id.kind_event = event_take;
    take_id.seq        = event_take ? event_seq : frame_hdr.seq;
    take_id.beats      = 0;
  end

  // Whether a frame goes after another: a later window, or the event frame of the same window
  function automatic logic in_order(frame_id_t earlier, frame_id_t later);
    logic signed [SEQ_BITS-1:0] step;
    step = later.seq - earlier.seq;
    return (step > 0) || (step == 0 && !earlier.kind_event && later.kind_event);
  endfunction

  // Queue the frames taken and fill in each one's length when its first record or head arrives
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed.delete();
      taken_any   <= 1'b0;
      out_beat    <= 0;
      window_owed <= 1'b0;
      event_owed  <= 1'b0;
    end else begin
      if (store_take) begin
        owed.push_back(take_id);
        last_taken <= take_id;
        taken_any  <= 1'b1;
        window_owed <= !event_take;
        event_owed  <= event_take;
      end
      if (rec.valid && rec.first && (rec.hdr.capture.output_sel != OUTPUT_EVENTS) && window_owed) begin
        owed[owed.size()-1].beats = rec.hdr.format ? TRACKED_BEATS : PLAIN_BEATS;
        window_owed <= 1'b0;
      end
      if (event_in.valid && event_in.head && event_owed) begin
        owed[owed.size()-1].beats = event_frame_beats(int'(event_in.hdr.events));
        event_owed <= 1'b0;
      end
      if (accept) begin
        out_beat <= axis.tlast ? 0 : out_beat + 1;
        if (axis.tlast) begin
          owed.pop_front();
        end
      end
    end
  end

  a_window_choice :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_take && !event_take && event_ready |-> $signed(event_seq - frame_hdr.seq) >= 0)
  else $error("window frame %0d taken ahead of event frame %0d", frame_hdr.seq, event_seq);

  a_event_choice :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_take && frame_ready && (frame_hdr.capture.output_sel != OUTPUT_EVENTS)
          |-> $signed(frame_hdr.seq - event_seq) > 0)
  else $error("event frame %0d taken ahead of window frame %0d", event_seq, frame_hdr.seq);

  a_take_order :
  assert property (@(posedge clk) disable iff (!rst_n) store_take && taken_any |-> in_order(last_taken, take_id))
  else $error("%s frame %0d taken after %s frame %0d", event_take ? "event" : "window", take_id.seq,
              last_taken.kind_event ? "event" : "window", last_taken.seq);

  a_beat_owed :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> owed.size() != 0)
  else $error("beat on the stream with no frame taken");

  a_owed_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_take |-> owed.size() - int'(accept && axis.tlast) < 3)
  else $error("a fourth frame taken before the first has left");

  a_frame_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && owed.size() != 0 && owed[0].beats != 0 |-> axis.tlast == (out_beat + 1 == owed[0].beats))
  else $error("tlast %0b on beat %0d of a %0d-beat frame", axis.tlast, out_beat, owed[0].beats);

  a_head_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && owed.size() != 0 && out_beat == 0 |-> axis.tdata[SEQ_BITS-1:0] == owed[0].seq)
  else $error("frame %0d on the stream where frame %0d was taken", axis.tdata[SEQ_BITS-1:0], owed[0].seq);

  a_head_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && owed.size() != 0 && out_beat == 1 |-> (axis.tdata[47:40] == EVENT_FORMAT) == owed[0].kind_event)
  else $error("frame %0d leaves as the wrong kind", owed[0].seq);

endmodule

bind tbx_pkt tbx_pkt_kinds_sva #(
    .TONES(CFG.tones)
) u_kinds_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .frame_ready(frame_ready),
    .frame_take (frame_take),
    .frame_hdr  (frame_hdr),
    .rec        (rec),
    .event_ready(event_ready),
    .event_take (event_take),
    .event_seq  (event_seq),
    .event_in   (event_in),
    .axis       (axis),
    .tready     (tready)
);
