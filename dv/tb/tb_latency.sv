// Frame latency report

module tb_latency #(
  parameter int TONES = 64,
  parameter int BEATS = 3 + 3 * TONES / 4
) (
  input  logic       clk,
  input  logic       active,
  input  logic       final_segment,
  input  logic       frame_strobe,
  input  int         frame_cycle,
  input  logic [7:0] frame_bytes[16 * BEATS],
  input  logic       finish,
  output logic       final_done,
  output int         errors
);
  import tb_pkg::*;

  window_t windows[longint];
  longint  limit;
  longint  worst_demodulator;
  longint  worst_generator;
  longint  worst_demodulator_sequence;
  longint  worst_generator_sequence;
  int      measured;
  longint  worst_event;
  longint  worst_event_sequence;
  int      measured_events;

  // Load windows and the limit
  initial begin
    automatic string dir = case_dir();
    void'(load_windows({dir, "/windows.txt"}, windows));
    limit = plusarg_int("latency_limit", json_int(case_json(), "latency_limit", -1));
    if (limit >= 0) $display("tb_latency: limit %0d cycles from the demodulators' window end", limit);
  end

  // Measure a frame from both window ends
  // Event frames are measured apart, from the demodulators' window end only,
  // and the limit applies to window frames.
  task automatic measure();
    longint sequence_number = 0;
    longint from_demodulator;
    longint from_generator;
    for (int i = 3; i >= 0; i--) sequence_number = (sequence_number << 8) | longint'(frame_bytes[i]);
    if (!windows.exists(sequence_number)) return;
    from_demodulator = longint'(frame_cycle) - 2 * windows[sequence_number].finish;
    from_generator = longint'(frame_cycle) - 2 * (windows[sequence_number].start + windows[sequence_number].length);
    if (frame_bytes[21] == 8'(FORMAT_EVENTS)) begin
      measured_events++;
      if (from_demodulator > worst_event) begin
        worst_event = from_demodulator;
        worst_event_sequence = sequence_number;
      end
      return;
    end
    measured++;
    if (from_demodulator > worst_demodulator) begin
      worst_demodulator = from_demodulator;
      worst_demodulator_sequence = sequence_number;
    end
    if (from_generator > worst_generator) begin
      worst_generator = from_generator;
      worst_generator_sequence = sequence_number;
    end
  endtask

  always @(posedge clk) begin
    if (active && final_segment && frame_strobe) measure();
    if (finish && !final_done) begin
      if (measured > 0) begin
        $display("tb_latency: %0d frames, worst last beat %0d cycles after the demodulators' window end (frame %0d)",
                 measured, worst_demodulator, worst_demodulator_sequence);
        $display("tb_latency: worst last beat %0d cycles after the generator's window end (frame %0d)",
                 worst_generator, worst_generator_sequence);
      end
      if (measured_events > 0)
        $display("tb_latency: %0d event frames, worst last beat %0d cycles after the demodulators' window end (frame %0d)",
                 measured_events, worst_event, worst_event_sequence);
      if (limit >= 0 && measured > 0 && worst_demodulator > limit) begin
        errors++;
        $display("ERROR tb_latency: worst latency %0d cycles exceeds the limit of %0d", worst_demodulator, limit);
      end
      final_done <= 1'b1;
    end
  end

  initial begin
    errors = 0;
    final_done = 0;
    measured = 0;
    measured_events = 0;
    worst_event = -(64'sd1 << 62);
    worst_event_sequence = -1;
    worst_demodulator = -(64'sd1 << 62);
    worst_generator = -(64'sd1 << 62);
    worst_demodulator_sequence = -1;
    worst_generator_sequence = -1;
  end

endmodule
