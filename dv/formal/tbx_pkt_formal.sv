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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awaiting <= 1'b0;
      lead     <= '0;
      sending  <= 1'b0;
      tone     <= '0;
    end else begin
      if (frame_take) begin
        awaiting <= 1'b1;
        lead     <= LEAD_BITS'(1);
      end else if (awaiting && !sending) begin
        lead <= lead + 1'b1;
      end
      if (awaiting && !sending && (records_go || lead == LEAD_BITS'(RECORD_LEAD))) begin
        sending <= 1'b1;
        tone    <= '0;
      end else if (sending) begin
        tone <= tone + 1'b1;
        if (tone == TONE_BITS'(TONES - 1)) begin
          sending  <= 1'b0;
          awaiting <= 1'b0;
        end
      end
    end
  end

  // Tie the format to 0 where the task asks, so that the unused format 1 logic drops out
  always_comb begin
    hdr_source = hdr_in;
    hdr_source.capture = '0;
`ifdef FORMAT_PLAIN
    hdr_source.format = 1'b0;
`endif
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
