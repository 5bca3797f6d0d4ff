// Frame builder checks

module tbx_pkt_sva
  import tbx_pkg::*;
#(
    parameter int unsigned TONES = 64
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 frame_take,
    input frame_hdr_t           frame_hdr,
    input rec_t                 rec,
    input logic                 event_take,
    input event_stream_t        event_in,
    input axis_t                axis,
    input logic                 tready,
    input logic                 written,
    input logic [AXIS_BITS-1:0] written_data,
    input logic [15:0]          stored
);

  localparam int unsigned PLAIN_BEATS = frame_beats(TONES);
  localparam int unsigned TRACKED_BEATS = frame_beats_tracked(TONES);
  localparam int unsigned FRAME_BEATS = (TRACKED_BEATS > PLAIN_BEATS) ? TRACKED_BEATS : PLAIN_BEATS;
  localparam int unsigned BEAT_BITS = $clog2(FRAME_BEATS);
  localparam int unsigned FORMAT_DEPTH = 4;
  localparam int unsigned RECORD_LEAD = 8 + LAT_QMON;
  // Cycles after a take within which tready held high brings the tlast of its frame
  localparam int unsigned FRAME_LIMIT = RECORD_LEAD + TONES + 10;
  localparam int unsigned AGE_BITS = $clog2(FRAME_LIMIT + 2);
  localparam int unsigned SCORE_BITS = $clog2(2 * FRAME_BEATS + 8);
  localparam int unsigned SCORE_DEPTH = 1 << SCORE_BITS;

  logic                 accept;
  logic                 last_accept;
  logic [BEAT_BITS-1:0] out_beat;
  logic [BEAT_BITS-1:0] in_beat;
  logic [2:0]           frames_open;
  logic                 window_started;
  logic                 frame_started;
  logic                 reserving_take;
  logic                 window_take;
  logic [BEAT_BITS-1:0] start_final;
  logic [BEAT_BITS-1:0] in_final;
  logic [BEAT_BITS-1:0] out_final;
  logic [BEAT_BITS-1:0] out_finals [FORMAT_DEPTH];
  logic                 out_events [FORMAT_DEPTH];
  logic [2:0]           windows_open;
  logic [1:0]           format_write;
  logic [1:0]           format_read;
  logic [2:0]           formats_open;
  logic                 awaiting;
  logic [AXIS_BITS-1:0] score_data [SCORE_DEPTH];
  logic                 score_last [SCORE_DEPTH];
  logic [SCORE_BITS-1:0] score_write;
  logic [SCORE_BITS-1:0] score_read;
  logic                 armed;
  logic [2:0]           behind;
  logic [AGE_BITS-1:0]  age;

  assign accept      = axis.tvalid && tready;
  assign last_accept = accept && axis.tlast;

  function automatic logic [BEAT_BITS-1:0] final_beat(logic format);
    return format ? BEAT_BITS'(TRACKED_BEATS - 1) : BEAT_BITS'(PLAIN_BEATS - 1);
  endfunction

  // Tell the takes that start a frame in the store from those of suppressed window frames
  assign window_take    = frame_take && (frame_hdr.capture.output_sel != OUTPUT_EVENTS);
  assign reserving_take = window_take || event_take;

  // Take each frame's length from its first record or its event head, for its writes and for its
  // beats on the stream
  assign window_started = rec.valid && rec.first && (rec.hdr.capture.output_sel != OUTPUT_EVENTS);
  assign frame_started  = window_started || (event_in.valid && event_in.head);
  assign start_final    = window_started ? final_beat(rec.hdr.format)
                                         : BEAT_BITS'(event_in.hdr.events) + BEAT_BITS'(2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_final     <= '0;
      format_write <= '0;
      format_read  <= '0;
      formats_open <= '0;
    end else begin
      if (frame_started) begin
        in_final                 <= start_final;
        out_finals[format_write] <= start_final;
        out_events[format_write] <= !window_started;
        format_write             <= format_write + 1'b1;
      end
      if (last_accept) begin
        format_read <= format_read + 1'b1;
      end
      formats_open <= formats_open + 3'(frame_started) - 3'(last_accept);
    end
  end

  assign out_final = out_finals[format_read];

  // Count beats and frames owed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_beat    <= '0;
      frames_open <= '0;
      windows_open <= '0;
      awaiting    <= 1'b0;
    end else begin
      if (accept) begin
        out_beat <= axis.tlast ? '0 : out_beat + 1'b1;
      end
      frames_open <= frames_open + 3'(reserving_take) - 3'(last_accept);
      windows_open <= windows_open + 3'(window_take) - 3'(last_accept && !out_events[format_read]);
      if (frame_take) begin
        awaiting <= 1'b1;
      end else if (rec.valid && rec.last) begin
        awaiting <= 1'b0;
      end
    end
  end

  // Keep every beat written to the frame store until it leaves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      score_write <= '0;
      score_read  <= '0;
      in_beat     <= '0;
    end else begin
      if (written) begin
        score_data[score_write] <= written_data;
        score_last[score_write] <= in_beat == in_final;
        score_write             <= score_write + 1'b1;
        in_beat <= (in_beat == in_final) ? '0 : in_beat + 1'b1;
      end
      if (accept) begin
        score_read <= score_read + 1'b1;
      end
    end
  end

  // Age of the oldest window frame taken while tready stays high
  // Event frames are left out, because their pace is set by the event stream.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed  <= 1'b0;
      behind <= '0;
      age    <= '0;
    end else if (armed && !tready) begin
      armed <= 1'b0;
    end else if (!armed && window_take && tready) begin
      armed  <= 1'b1;
      behind <= frames_open - 3'(last_accept);
      age    <= '0;
    end else if (armed) begin
      if (age != '1) begin
        age <= age + 1'b1;
      end
      if (last_accept) begin
        if (behind == '0) begin
          armed <= 1'b0;
        end else begin
          behind <= behind - 1'b1;
        end
      end
    end
  end

  a_frame_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> formats_open != '0 && axis.tlast == (out_beat == out_final))
  else $error("tlast on beat %0d of a %0d-beat frame", out_beat, out_final + 1'b1);

  a_beat_owed :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> frames_open != '0)
  else $error("beat without a taken frame");

  // Allow three frames owed, because a short event frame can leave the store while the last beats
  // of the frame before it still wait for tready
  a_frames_owed :
  assert property (@(posedge clk) disable iff (!rst_n) frames_open <= 3'd3)
  else $error("more than three frames owed");

  a_window_frames_owed :
  assert property (@(posedge clk) disable iff (!rst_n) windows_open <= 3'd2)
  else $error("more than two window frames owed");

  a_take_after_records :
  assert property (@(posedge clk) disable iff (!rst_n) frame_take |-> !awaiting)
  else $error("take before the records of the last frame arrived");

  a_store_room :
  assert property (@(posedge clk) disable iff (!rst_n) written |-> 32'(stored) < 32'(in_final) + 1)
  else $error("frame store written with %0d beats in a %0d-beat frame", stored, in_final + 1'b1);

  a_held_valid :
  assert property (@(posedge clk) disable iff (!rst_n) axis.tvalid && !tready |=> axis.tvalid)
  else $error("tvalid dropped under backpressure");

  a_held_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      axis.tvalid && !tready |=> $stable(axis.tdata) && $stable(axis.tlast))
  else $error("beat changed under backpressure");

  a_beat_kept :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> score_read != score_write)
  else $error("beat leaves that was never written");

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> axis.tdata == score_data[score_read])
  else $error("beat out of order, lost or duplicated");

  a_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> axis.tlast == score_last[score_read])
  else $error("tlast moved on its way through the frame store");

  a_frame_bound :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> age < AGE_BITS'(FRAME_LIMIT))
  else $error("frame not finished %0d cycles after its take", FRAME_LIMIT);

endmodule

bind tbx_pkt tbx_pkt_sva #(
    .TONES(CFG.tones)
) u_formal_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .frame_take  (frame_take),
    .frame_hdr   (frame_hdr),
    .rec         (rec),
    .event_take  (event_take),
    .event_in    (event_in),
    .axis        (axis),
    .tready      (tready),
    .written     (wr_valid_q),
    .written_data(wr_data_q),
    .stored      (16'(stored_q))
);
