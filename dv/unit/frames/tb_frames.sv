// Frame checker on frames of both record formats

module tb_frames;
  import tb_pkg::*;
  import tb_unit_pkg::*;

  localparam int TONES = 64;
  localparam int BEATS = 3 + 3 * TONES / 4;
  localparam int GAP = 3;
  localparam int WATCHDOG = 20000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic         active = 1'b0;
  int           cycle = 0;
  int           next_cycle;
  logic [127:0] axis_tdata = '0;
  logic         axis_tlast = 1'b0;
  logic         axis_tvalid = 1'b0;
  logic         axis_tready;
  logic         frame_strobe;
  int           frame_cycle;
  int           frame_beats;
  logic [7:0]   frame_bytes[16 * BEATS];
  int           sink_errors;
  int           sink_frames;
  longint       sink_beats;
  logic         finish = 1'b0;
  logic         check_done;
  int           check_errors;

  assign next_cycle = active ? cycle + 1 : 0;

  tb_axis_sink #(.TONES(TONES)) sink (
    .clk          (clk),
    .active       (active),
    .cycle        (cycle),
    .next_cycle   (next_cycle),
    .axis_tdata   (axis_tdata),
    .axis_tkeep   (16'hFFFF),
    .axis_tlast   (axis_tlast),
    .axis_tvalid  (axis_tvalid),
    .axis_tready  (axis_tready),
    .frame_strobe (frame_strobe),
    .frame_cycle  (frame_cycle),
    .frame_beats  (frame_beats),
    .frame_bytes  (frame_bytes),
    .errors       (sink_errors),
    .frames       (sink_frames),
    .beats        (sink_beats)
  );

  tb_frame_check #(
    .TONES         (TONES),
    .KINDS_REQUIRED(1'b0)
  ) frame_check (
    .clk           (clk),
    .active        (active),
    .final_segment (1'b1),
    .frame_strobe  (frame_strobe),
    .frame_cycle   (frame_cycle),
    .frame_beats   (frame_beats),
    .frame_bytes   (frame_bytes),
    .drops_valid   (1'b0),
    .drops_value   (32'h0),
    .finish        (finish),
    .final_done    (check_done),
    .errors        (check_errors)
  );

  // Load the frames to send and the faults each must raise
  // A count of -1 marks a frame whose tlast only the sink can fault, so it
  // never reaches the checker.
  string  frames[$];
  int     faults[longint];
  int     total_faults = 0;
  int     sink_faults = 0;
  int     checked_frames = 0;

  initial begin
    automatic string dir = case_dir();
    string line;
    string words[$];
    int    fd;
    fd = open_vectors("tb_frames", {dir, "/stream.txt"});
    while ($fgets(line, fd) > 0) begin
      if (blank_line(line)) continue;
      split_words(line, words);
      if (words.size() != 3) $fatal(1, "tb_frames: stream.txt line %s", line);
      frames.push_back(words[2]);
      faults[parse_int(words[0])] = int'(parse_int(words[1]));
      if (parse_int(words[1]) < 0) begin
        sink_faults++;
      end else begin
        total_faults += int'(parse_int(words[1]));
        checked_frames++;
      end
    end
    $fclose(fd);
    $display("tb_frames: %0d frames to send, %0d faults for the checker and %0d for the sink", frames.size(),
             total_faults, sink_faults);
  end

  // Count cycles after a short reset
  always @(posedge clk) begin
    if (active) cycle <= cycle + 1;
  end

  // Drive the stream beat by beat, holding each beat until it is taken
  int position = 0;
  int beat = 0;
  int gap = 0;

  function automatic logic [127:0] beat_data(string text, int number);
    logic [127:0] data;
    for (int i = 0; i < 16; i++) data[8 * i +: 8] = 8'(parse_hex(text.substr(32 * number + 2 * i, 32 * number + 2 * i + 1)));
    return data;
  endfunction

  always @(posedge clk) begin
    if (active && (!axis_tvalid || axis_tready)) begin
      if (axis_tvalid && axis_tlast) begin
        position <= position + 1;
        beat <= 0;
        gap <= GAP;
        axis_tvalid <= 1'b0;
        axis_tlast <= 1'b0;
      end else if (gap > 0) begin
        gap <= gap - 1;
      end else if (position < frames.size()) begin
        automatic int count = frames[position].len() / 32;
        automatic int number = axis_tvalid ? beat + 1 : 0;
        axis_tvalid <= 1'b1;
        axis_tdata <= beat_data(frames[position], number);
        axis_tlast <= number == count - 1;
        beat <= number;
      end
    end
  end

  // Check the faults found in each frame
  // The checker judges a frame at the edge that ends its strobe, so the count
  // is read at the falling edge after that.
  int     seen = 0;
  int     previous_errors = 0;
  int     wrong = 0;
  bit     pending = 0;
  longint pending_sequence;

  always @(negedge clk) begin
    if (active && pending) begin
      int found;
      found = check_errors - previous_errors;
      previous_errors = check_errors;
      pending = 0;
      seen++;
      if (!faults.exists(pending_sequence) || found != faults[pending_sequence]) begin
        wrong++;
        $display("ERROR tb_frames: frame %0d raised %0d faults, %0d expected", pending_sequence, found,
                 faults.exists(pending_sequence) ? faults[pending_sequence] : -1);
      end else begin
        $display("tb_frames: frame %0d of %0d beats raised %0d faults as expected", pending_sequence, frame_beats,
                 found);
      end
    end
    if (active && frame_strobe) begin
      pending_sequence = 0;
      for (int i = 3; i >= 0; i--) pending_sequence = (pending_sequence << 8) | longint'(frame_bytes[i]);
      pending = 1;
    end
  end

  // Stop a hung run
  tb_watchdog #(
      .BENCH ("tb_frames"),
      .CYCLES(WATCHDOG)
  ) u_watchdog (
      .clk   (clk),
      .detail($sformatf(", %0d of %0d frames checked", seen, checked_frames)),
      .cycle ()
  );

  // Run, then close the checker
  initial begin
    repeat (4) @(posedge clk);
    active <= 1'b1;
    wait (position == frames.size() && seen == checked_frames);
    @(posedge clk);
    finish <= 1'b1;
    wait (check_done);
    @(negedge clk);
    if (seen != checked_frames) wrong++;
    if (sink_errors != sink_faults) wrong++;
    if (check_errors != total_faults) wrong++;
    $display("tb_frames: %0d of %0d frames checked, %0d faults found of %0d, %0d sink faults of %0d", seen,
             checked_frames, check_errors, total_faults, sink_errors, sink_faults);
    if (wrong != 0) $fatal(1, "tb_frames: %0d checks failed", wrong);
    $display("PASS tb_frames");
    $finish;
  end

endmodule
