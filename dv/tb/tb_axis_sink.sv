// AXI4-Stream sink

module tb_axis_sink #(
  parameter int TONES = 64,
  parameter int BEATS = 3 + 3 * TONES / 4
) (
  input  logic         clk,
  input  logic         active,
  input  int           cycle,
  input  int           next_cycle,
  input  logic [127:0] axis_tdata,
  input  logic [15:0]  axis_tkeep,
  input  logic         axis_tlast,
  input  logic         axis_tvalid,
  output logic         axis_tready,
  output logic         frame_strobe,
  output int           frame_cycle,
  output int           frame_beats,
  output logic [7:0]   frame_bytes[16 * BEATS],
  output int           errors,
  output int           frames,
  output longint       beats
);
  import tb_pkg::*;

  localparam int PLAIN_BEATS = 3 + 9 * TONES / 16;
  localparam int TRACKED_BEATS = 3 + 3 * TONES / 4;
  localparam int EVENT_LIMIT = event_limit(TONES);

  bit           ready[$];
  int           beat;
  int           length;
  logic         waiting;
  logic [127:0] held_data;
  logic [15:0]  held_keep;
  logic         held_last;

  // Load the ready pattern
  initial begin
    automatic string dir = case_dir();
    string line;
    int fd;
    fd = $fopen({dir, "/ready.txt"}, "r");
    if (fd != 0) begin
      while ($fgets(line, fd) > 0) begin
        if (blank_line(line)) continue;
        ready.push_back(parse_int(line) != 0);
      end
      $fclose(fd);
    end
    $display("tb_axis_sink: %0d cycles of ready pattern, %0d or %0d beats a window frame, 3 to %0d an event frame",
             ready.size(), PLAIN_BEATS, TRACKED_BEATS, 3 + EVENT_LIMIT);
    if (BEATS < TRACKED_BEATS || BEATS < 3 + EVENT_LIMIT)
      $fatal(1, "tb_axis_sink: room for %0d beats, a frame can have %0d", BEATS,
             (TRACKED_BEATS > 3 + EVENT_LIMIT) ? TRACKED_BEATS : 3 + EVENT_LIMIT);
  end

  // Report a protocol fault
  task automatic fault(string message);
    errors++;
    $display("ERROR tb_axis_sink: cycle %0d: %s", cycle, message);
  endtask

  always @(posedge clk) begin
    frame_strobe <= 1'b0;

    // Drive ready for the next cycle
    if (next_cycle < 0) axis_tready <= 1'b0;
    else axis_tready <= (next_cycle < ready.size()) ? ready[next_cycle] : 1'b1;

    if (!active) begin
      beat <= 0;
      length <= PLAIN_BEATS;
      waiting <= 1'b0;
    end else begin
      // Check the beat held while ready was low
      if (waiting && (axis_tvalid !== 1'b1 || axis_tdata !== held_data || axis_tkeep !== held_keep
                      || axis_tlast !== held_last))
        fault("tvalid dropped or the beat changed while waiting for tready");

      if (axis_tvalid === 1'b1) begin
        if (axis_tkeep !== 16'hFFFF) fault($sformatf("tkeep 0x%04h is not all ones", axis_tkeep));
        waiting <= (axis_tready !== 1'b1);
        held_data <= axis_tdata;
        held_keep <= axis_tkeep;
        held_last <= axis_tlast;
      end else begin
        waiting <= 1'b0;
        if (axis_tvalid !== 1'b0) fault("tvalid is unknown");
      end

      // Collect an accepted beat
      // Byte 21, in beat 1, gives the frame's kind and so its length. An event
      // frame has 3 + E beats with E in bytes 24 to 25, also in beat 1, and a
      // count above the limit is cut to it to keep the frame in the buffer.
      if (axis_tvalid === 1'b1 && axis_tready === 1'b1) begin
        int beats_now;
        int events;
        beats_now = length;
        if (beat == 1) begin
          case (axis_tdata[8 * 5 +: 8])
            8'(FORMAT_PLAIN): beats_now = PLAIN_BEATS;
            8'(FORMAT_TRACKED): beats_now = TRACKED_BEATS;
            8'(FORMAT_EVENTS): begin
              events = int'(axis_tdata[8 * 8 +: 16]);
              if (events > EVENT_LIMIT) begin
                fault($sformatf("event frame with %0d events, a window holds %0d", events, EVENT_LIMIT));
                events = EVENT_LIMIT;
              end
              beats_now = 3 + events;
            end
            default: begin
              fault($sformatf("record format %0d in byte 21", axis_tdata[8 * 5 +: 8]));
              beats_now = PLAIN_BEATS;
            end
          endcase
          length <= beats_now;
        end
        beats <= beats + 1;
        for (int i = 0; i < 16; i++) frame_bytes[16 * beat + i] <= axis_tdata[8 * i +: 8];
        if (axis_tlast !== (beat == beats_now - 1)) begin
          fault($sformatf("tlast %b at beat %0d of a %0d-beat frame", axis_tlast, beat, beats_now));
          beat <= 0;
        end else if (beat == beats_now - 1) begin
          beat <= 0;
          frames <= frames + 1;
          frame_strobe <= 1'b1;
          frame_cycle <= cycle;
          frame_beats <= beats_now;
        end else begin
          beat <= beat + 1;
        end
      end
    end
  end

  // Hold the beat while tready is low
  property beat_held;
    @(posedge clk) disable iff (!active)
      axis_tvalid && !axis_tready |=> axis_tvalid && $stable(axis_tdata) && $stable(axis_tkeep) && $stable(axis_tlast);
  endproperty
  assert property (beat_held) else $error("tb_axis_sink: beat not held while tready low");

  initial begin
    errors = 0;
    frames = 0;
    beats = 0;
    frame_beats = PLAIN_BEATS;
  end

endmodule
