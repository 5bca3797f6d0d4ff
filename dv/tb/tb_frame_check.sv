// Frame checker

module tb_frame_check #(
  parameter int TONES = 64,
  parameter int BEATS = 3 + 3 * TONES / 4
) (
  input  logic       clk,
  input  logic       active,
  input  logic       final_segment,
  input  logic       frame_strobe,
  input  int         frame_cycle,
  input  int         frame_beats,
  input  logic [7:0] frame_bytes[16 * BEATS],
  input  logic       drops_valid,
  input  logic [31:0] drops_value,
  input  logic       finish,
  output logic       final_done,
  output int         errors
);
  import tb_pkg::*;

  localparam int PLAIN_BYTES = 16 * (3 + 9 * TONES / 16);
  localparam int TRACKED_BYTES = 16 * (3 + 3 * TONES / 4);
  localparam int OFFSET_LIMIT = 1023;
  localparam int MISMATCH_PRINTS = 8;

  string   expected[longint];
  string   optional[longint];
  window_t windows[longint];
  bit      have_windows;
  longint  last_expected;
  bit      received[longint];
  longint  highest;
  longint  previous;
  int      matched;
  int      ignored;
  int      open_frames;
  int      open_digits;
  int      tracked_frames;
  bit      drops_checked;
  int      capture;

  // Load one file of frames, keyed by sequence number
  function automatic void load_frames(string path, bit required, ref string frames[longint]);
    string line;
    string words[$];
    int fd;
    int line_number;

    line_number = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      if (required) $fatal(1, "tb_frame_check: cannot open %s", path);
      return;
    end
    while ($fgets(line, fd) > 0) begin
      longint sequence_number;
      string  text;
      line_number++;
      if (blank_line(line)) continue;
      split_words(line, words);
      text = words[words.size() - 1];
      if (text.len() != 2 * PLAIN_BYTES && text.len() != 2 * TRACKED_BYTES)
        $fatal(1, "tb_frame_check: %s line %0d holds %0d hex digits, a %0d-tone frame has %0d or %0d",
               path, line_number, text.len(), TONES, 2 * PLAIN_BYTES, 2 * TRACKED_BYTES);
      if (text.substr(42, 43) != ((text.len() == 2 * TRACKED_BYTES) ? "01" : "00"))
        $fatal(1, "tb_frame_check: %s line %0d has record format %s in a frame of %0d bytes",
               path, line_number, text.substr(42, 43), text.len() / 2);
      if (words.size() > 1) begin
        sequence_number = parse_int(words[0]);
      end else begin
        sequence_number = 0;
        for (int i = 3; i >= 0; i--)
          sequence_number = (sequence_number << 8) | longint'(parse_hex(text.substr(2 * i, 2 * i + 1)));
      end
      frames[sequence_number] = text;
      if (sequence_number > last_expected) last_expected = sequence_number;
    end
    $fclose(fd);
  endfunction

  // Load expected frames and windows
  // maybe.txt holds frames that the model cannot tell sent from dropped,
  // because the run ends near them. Each is compared if it arrives.
  initial begin
    automatic string dir = case_dir();
    last_expected = -1;
    load_frames({dir, "/expected.txt"}, 1, expected);
    load_frames({dir, "/maybe.txt"}, 0, optional);
    have_windows = load_windows({dir, "/windows.txt"}, windows) >= 0;

    // Open the capture of received frames
    begin
      string path;
      if (!$value$plusargs("frames_out=%s", path)) path = {dir, "/received.txt"};
      capture = $fopen(path, "w");
      if (capture == 0) $display("tb_frame_check: cannot write %s, frames are not captured", path);
    end
    $display("tb_frame_check: %0d expected and %0d optional frames up to sequence number %0d, %0d windows",
             expected.num(), optional.num(), last_expected, windows.num());
  end

  // Take one expected byte and the bits it fixes
  // An x digit leaves its four bits to the post-run check of a case whose
  // records depend on the frame that a monitor write reached.
  function automatic void expected_byte(string text, int index, output logic [7:0] value, output logic [7:0] care,
                                        output int open);
    value = 8'h00;
    care = 8'h00;
    open = 0;
    for (int d = 0; d < 2; d++) begin
      byte ch = text.getc(2 * index + d);
      value = value << 4;
      care = care << 4;
      if (ch == "x") begin
        open++;
      end else begin
        value[3:0] = 4'(hex_digit(ch));
        care[3:0] = 4'hF;
      end
    end
  endfunction

  // Report a fault
  function automatic void fault(string message);
    errors++;
    $display("ERROR tb_frame_check: %s", message);
  endfunction

  // Read a little-endian field
  function automatic longint unsigned field(int offset, int size);
    longint unsigned value = 0;
    for (int i = size - 1; i >= 0; i--) value = (value << 8) | longint'(frame_bytes[offset + i]);
    return value;
  endfunction

  // Check one received frame
  // Record format 1 has 12-byte records: I, Q, the flag byte, a zero byte
  // and the offset in force, which never exceeds the bound of 1,023 bins.
  task automatic check_frame();
    longint      sequence_number = longint'(field(0, 4));
    longint      epoch = longint'(field(4, 4));
    longint      length = longint'(field(16, 2));
    longint      tone_count = longint'(field(18, 2));
    logic [7:0]  flags = frame_bytes[20];
    bit          tracked = frame_bytes[21] == 8'd1;
    int          record = tracked ? 12 : 9;
    int          size = tracked ? TRACKED_BYTES : PLAIN_BYTES;
    int          crc_offset = size - 4;
    logic [31:0] crc = 32'hFFFF_FFFF;
    string       tag = $sformatf("frame %0d (last beat in cycle %0d)", sequence_number, frame_cycle);

    // Capture the frame in the layout of expected.txt
    if (capture != 0 && final_segment) begin
      $fwrite(capture, "%0d ", sequence_number);
      for (int i = 0; i < size; i++) $fwrite(capture, "%02x", frame_bytes[i]);
      $fwrite(capture, "\n");
    end

    // Recompute the CRC
    if (16 * frame_beats != size)
      fault($sformatf("%s: %0d beats with record format %0d in byte 21", tag, frame_beats, frame_bytes[21]));
    for (int i = 0; i < crc_offset; i++) crc = crc32_byte(crc, frame_bytes[i]);
    crc = ~crc;
    if (crc !== 32'(field(crc_offset, 4)))
      fault($sformatf("%s: CRC 0x%08h in the frame, 0x%08h computed", tag, 32'(field(crc_offset, 4)), crc));

    // Check the fixed fields
    if (tone_count != longint'(TONES)) fault($sformatf("%s: tone count %0d, build has %0d", tag, tone_count, TONES));
    if (flags[7:3] != 0 || frame_bytes[21] > 1 || field(24, 8) != 0)
      fault($sformatf("%s: reserved header bits set", tag));
    for (int tone = 0; tone < TONES; tone++) begin
      int          base = 32 + record * tone;
      logic [7:0]  tone_flags = frame_bytes[base + 8];
      int          offset = int'($signed(16'(field(base + 10, 2))));
      if ((!tracked && tone_flags[7] != 1'b0) || tone_flags[2:0] != flags[2:0])
        fault($sformatf("%s: flag byte 0x%02h of tone %0d disagrees with window flags 0x%02h",
                        tag, tone_flags, tone, flags));
      if (tracked && (frame_bytes[base + 9] != 0 || offset > OFFSET_LIMIT || offset < -OFFSET_LIMIT))
        fault($sformatf("%s: tone %0d has pad byte 0x%02h and offset %0d", tag, tone, frame_bytes[base + 9], offset));
    end
    for (int i = 32 + record * TONES; i < crc_offset; i++)
      if (frame_bytes[i] != 0) fault($sformatf("%s: trailer byte %0d is 0x%02h", tag, i, frame_bytes[i]));
    if (tracked) tracked_frames++;

    // Check the order of sequence numbers
    if (received.exists(sequence_number)) fault($sformatf("%s: sequence number received twice", tag));
    else if (previous >= 0 && sequence_number < previous)
      fault($sformatf("%s: sequence number after %0d", tag, previous));
    received[sequence_number] = 1;
    previous = sequence_number;
    if (sequence_number > highest) highest = sequence_number;

    if (sequence_number > last_expected) begin
      ignored++;
      return;
    end

    // Compare with the model bit for bit
    if (!expected.exists(sequence_number) && !optional.exists(sequence_number)) begin
      fault($sformatf("%s: unexpected frame, the model %s", tag,
                      windows.exists(sequence_number) ? "drops it" : "has no such window"));
    end else begin
      string text = expected.exists(sequence_number) ? expected[sequence_number] : optional[sequence_number];
      int    differences = 0;
      int    unchecked = 0;
      if (text.len() != 2 * size)
        fault($sformatf("%s: record format %0d, the model's frame has %0d bytes", tag, frame_bytes[21],
                        text.len() / 2));
      for (int i = 0; i < size && text.len() == 2 * size; i++) begin
        logic [7:0] value;
        logic [7:0] care;
        int         open;
        expected_byte(text, i, value, care, open);
        unchecked += open;
        if (((value ^ frame_bytes[i]) & care) !== 8'h00) begin
          if (differences < MISMATCH_PRINTS)
            $display("ERROR tb_frame_check: %s byte %0d: expected 0x%02h under mask 0x%02h, seen 0x%02h",
                     tag, i, value, care, frame_bytes[i]);
          differences++;
        end
      end
      if (unchecked > 0) begin
        open_frames++;
        open_digits += unchecked;
      end
      if (differences > 0) fault($sformatf("%s: %0d bytes differ from the model", tag, differences));
      else if (text.len() == 2 * size) matched++;
    end

    // Check the window against the model's truth
    if (have_windows) begin
      if (!windows.exists(sequence_number)) begin
        fault($sformatf("%s: no window in windows.txt", tag));
      end else begin
        window_t window = windows[sequence_number];
        if (length != window.length || (window.epoch >= 0 && epoch != window.epoch))
          fault($sformatf("%s: epoch %0d and N %0d, the window has epoch %0d and N %0d",
                          tag, epoch, length, window.epoch, window.length));
        if (window.over_range && !flags[0]) fault($sformatf("%s: overlaps an over-range sample, not flagged", tag));
        if (window.clip && !flags[1]) fault($sformatf("%s: overlaps a clip, not flagged", tag));
        if (window.reconfiguration && !flags[2]) fault($sformatf("%s: overlaps a reconfiguration, not flagged", tag));
      end
    end
  endtask

  // Check the drop count against the gaps
  // Windows completed after the highest received one may already be counted
  // as dropped, so those widen the accepted range upwards only.
  task automatic check_drops();
    longint missing = (highest < 0) ? 0 : highest + 1 - longint'(received.num());
    longint later = 0;
    foreach (windows[sequence_number])
      if (sequence_number > highest) later++;
    $display("tb_frame_check: %0d sequence numbers missing up to %0d, DROPS reads %0d, %0d windows after it",
             missing, highest, drops_value, later);
    if (longint'(drops_value) < missing || longint'(drops_value) > missing + later)
      fault($sformatf("DROPS reads %0d but %0d sequence numbers up to %0d are missing",
                      drops_value, missing, highest));
  endtask

  // Check that every expected frame arrived
  task automatic check_missing();
    foreach (expected[sequence_number])
      if (!received.exists(sequence_number))
        fault($sformatf("frame %0d expected but not received", sequence_number));
    $display("tb_frame_check: %0d frames matched the model, %0d received past the expected ones, %0d in record format 1",
             matched, ignored, tracked_frames);
    if (open_frames > 0)
      $display("tb_frame_check: %0d of them with %0d hex digits left open, which only the post-run check judges",
               open_frames, open_digits);
  endtask

  always @(posedge clk) begin
    if (!active) begin
      if (received.num() > 0)
        $display("tb_frame_check: reset after %0d frames, %0d of them matched the model", received.num(), matched);
      received.delete();
      highest = -1;
      previous = -1;
      matched = 0;
      ignored = 0;
      open_frames = 0;
      open_digits = 0;
      tracked_frames = 0;
      drops_checked = 0;
    end else begin
      if (frame_strobe) check_frame();
      if (final_segment && drops_valid && !drops_checked) begin
        check_drops();
        drops_checked = 1;
      end
      if (finish && !final_done) begin
        check_missing();
        if (capture != 0) $fclose(capture);
        final_done <= 1'b1;
      end
    end
  end

  initial begin
    errors = 0;
    final_done = 0;
    highest = -1;
    previous = -1;
  end

endmodule
