// Frame checker

module tb_frame_check #(
  parameter int TONES = 64,
  parameter int BEATS = 3 + 3 * TONES / 4,
  // Only the frame builder's unit testbench, whose vectors have no window kinds, clears it
  parameter bit KINDS_REQUIRED = 1'b1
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
  input  logic       capture_drops_valid = 1'b0,
  input  logic [31:0] capture_drops_value = 32'h0,
  input  logic       finish,
  output logic       final_done,
  output int         errors
);
  import tb_pkg::*;

  localparam int PLAIN_BYTES = 16 * (3 + 9 * TONES / 16);
  localparam int TRACKED_BYTES = 16 * (3 + 3 * TONES / 4);
  localparam int EVENT_LIMIT = event_limit(TONES);
  localparam int OFFSET_LIMIT = 1023;
  localparam int MISMATCH_PRINTS = 8;
  localparam int HEADER_BYTES = 24;

  // Frame kinds
  // Expected and received frames are keyed by 2 x sequence number + kind, so
  // a window frame and the event frame of the same window sort in the order
  // in which they must leave.
  localparam int WINDOW_FRAME = 0;
  localparam int EVENT_FRAME = 1;
  localparam int KINDS = 2;

  // What the model makes of each frame of a window
  typedef enum int {
    KIND_EXPECTED,
    KIND_MAYBE,
    KIND_DROPPED,
    KIND_SUPPRESSED,
    KIND_NONE,
    KIND_OPEN
  } frame_kind_e;

  typedef struct {
    longint      epoch;
    bit          capture;
    string       select;
    frame_kind_e frame[KINDS];
  } window_kind_t;

  string   expected[longint];
  string   optional[longint];
  window_t windows[longint];
  bit      have_windows;
  window_kind_t window_kinds[longint];
  bit      have_kinds;
  longint  last_expected[KINDS];
  bit      received[longint];
  int      received_count[KINDS];
  logic [8 * HEADER_BYTES - 1:0] window_headers[longint];
  longint  highest[KINDS];
  longint  previous[KINDS];
  longint  previous_key;
  int      matched[KINDS];
  int      ignored[KINDS];
  int      open_frames;
  int      open_digits;
  int      tracked_frames;
  int      events_seen;
  int      event_bits_seen[4];
  longint  retuned_minimum;
  bit      drops_checked;
  bit      capture_drops_checked;
  int      capture;

  function automatic longint frame_key(longint sequence_number, int kind);
    return 2 * sequence_number + longint'(kind);
  endfunction

  function automatic string kind_name(int kind);
    return (kind == EVENT_FRAME) ? "event frame" : "frame";
  endfunction

  // Read a little-endian field of an expected frame's text
  function automatic longint unsigned text_field(string text, int offset, int size);
    longint unsigned value = 0;
    for (int i = size - 1; i >= 0; i--)
      value = (value << 8) | longint'(parse_hex(text.substr(2 * (offset + i), 2 * (offset + i) + 1)));
    return value;
  endfunction

  // Load one file of frames, keyed by kind and sequence number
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
      int     kind;
      line_number++;
      if (blank_line(line)) continue;
      split_words(line, words);
      text = words[words.size() - 1];
      kind = (text.len() >= 2 * 32 && text.substr(42, 43) == "02") ? EVENT_FRAME : WINDOW_FRAME;

      // Check the length against the kind in byte 21
      if (kind == EVENT_FRAME) begin
        int events = int'(text_field(text, 24, 2));
        if (events > EVENT_LIMIT || text.len() != 2 * frame_size(FORMAT_EVENTS, events, TONES))
          $fatal(1, "tb_frame_check: %s line %0d holds %0d hex digits, an event frame with %0d events has %0d",
                 path, line_number, text.len(), events, 2 * frame_size(FORMAT_EVENTS, events, TONES));
      end else begin
        if (text.len() != 2 * PLAIN_BYTES && text.len() != 2 * TRACKED_BYTES)
          $fatal(1, "tb_frame_check: %s line %0d holds %0d hex digits, a %0d-tone frame has %0d or %0d",
                 path, line_number, text.len(), TONES, 2 * PLAIN_BYTES, 2 * TRACKED_BYTES);
        if (text.substr(42, 43) != ((text.len() == 2 * TRACKED_BYTES) ? "01" : "00"))
          $fatal(1, "tb_frame_check: %s line %0d has record format %s in a frame of %0d bytes",
                 path, line_number, text.substr(42, 43), text.len() / 2);
      end

      if (words.size() > 1) sequence_number = parse_int(words[0]);
      else sequence_number = longint'(text_field(text, 0, 4));
      frames[frame_key(sequence_number, kind)] = text;
      if (sequence_number > last_expected[kind]) last_expected[kind] = sequence_number;
    end
    $fclose(fd);
  endfunction

  // Name a frame kind as kinds.txt writes it
  function automatic frame_kind_e parse_kind(string word, string path, int line_number);
    case (word)
      "expected":   return KIND_EXPECTED;
      "maybe":      return KIND_MAYBE;
      "dropped":    return KIND_DROPPED;
      "suppressed": return KIND_SUPPRESSED;
      "none":       return KIND_NONE;
      "open":       return KIND_OPEN;
      default:      $fatal(1, "tb_frame_check: %s line %0d has frame kind %s", path, line_number, word);
    endcase
    return KIND_NONE;
  endfunction

  // Load kinds.txt, what becomes of both frames of every window
  function automatic int load_kinds(string path);
    string line;
    string words[$];
    int line_number = 0;
    int fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while ($fgets(line, fd) > 0) begin
      window_kind_t entry;
      line_number++;
      if (blank_line(line)) continue;
      split_words(line, words);
      if (words.size() != 6)
        $fatal(1, "tb_frame_check: %s line %0d has %0d fields, expected 6", path, line_number, words.size());
      if (words[2] != "on" && words[2] != "off")
        $fatal(1, "tb_frame_check: %s line %0d has capture %s", path, line_number, words[2]);
      if (words[3] != "WINDOWS" && words[3] != "BOTH" && words[3] != "EVENTS")
        $fatal(1, "tb_frame_check: %s line %0d has output select %s", path, line_number, words[3]);
      entry.epoch = parse_int(words[1]);
      entry.capture = words[2] == "on";
      entry.select = words[3];
      entry.frame[WINDOW_FRAME] = parse_kind(words[4], path, line_number);
      entry.frame[EVENT_FRAME] = parse_kind(words[5], path, line_number);
      window_kinds[parse_int(words[0])] = entry;
    end
    $fclose(fd);
    return window_kinds.num();
  endfunction

  // Check the kinds against the settings and the frame lists
  // A window frame is suppressed exactly when capture is on in EVENTS mode,
  // and an event frame exists only when capture is on in another mode. The
  // lists hold exactly the frames that kinds.txt calls expected or maybe.
  function automatic void check_kinds(string path);
    foreach (window_kinds[sequence_number]) begin
      window_kind_t entry = window_kinds[sequence_number];
      bit suppress = entry.capture && entry.select == "EVENTS";
      bit events = entry.capture && entry.select != "WINDOWS";
      if (have_windows && !windows.exists(sequence_number))
        $fatal(1, "tb_frame_check: %s lists window %0d, which windows.txt does not", path, sequence_number);
      if (have_windows && windows[sequence_number].epoch != entry.epoch)
        $fatal(1, "tb_frame_check: %s gives window %0d epoch %0d, windows.txt %0d", path, sequence_number,
               entry.epoch, windows[sequence_number].epoch);
      if ((entry.frame[WINDOW_FRAME] == KIND_SUPPRESSED) != suppress || entry.frame[WINDOW_FRAME] == KIND_NONE)
        $fatal(1, "tb_frame_check: %s gives window %0d a window frame %s with capture %s in %s mode", path,
               sequence_number, entry.frame[WINDOW_FRAME].name(), entry.capture ? "on" : "off", entry.select);
      if ((entry.frame[EVENT_FRAME] == KIND_NONE) == events || entry.frame[EVENT_FRAME] == KIND_SUPPRESSED)
        $fatal(1, "tb_frame_check: %s gives window %0d an event frame %s with capture %s in %s mode", path,
               sequence_number, entry.frame[EVENT_FRAME].name(), entry.capture ? "on" : "off", entry.select);
      for (int kind = 0; kind < KINDS; kind++) begin
        longint key = frame_key(sequence_number, kind);
        if ((entry.frame[kind] == KIND_EXPECTED) != expected.exists(key)
            || (entry.frame[kind] == KIND_MAYBE) != optional.exists(key))
          $fatal(1, "tb_frame_check: %s calls the %s of window %0d %s, but expected.txt %s it and maybe.txt %s it",
                 path, kind_name(kind), sequence_number, entry.frame[kind].name(),
                 expected.exists(key) ? "lists" : "omits", optional.exists(key) ? "lists" : "omits");
      end
    end
    foreach (windows[sequence_number])
      if (!window_kinds.exists(sequence_number))
        $fatal(1, "tb_frame_check: window %0d of windows.txt is missing from %s", sequence_number, path);
    foreach (expected[key])
      if (!window_kinds.exists(key >>> 1))
        $fatal(1, "tb_frame_check: expected.txt lists the %s of window %0d, which %s does not",
               kind_name(int'(key & 1)), key >>> 1, path);
    foreach (optional[key])
      if (!window_kinds.exists(key >>> 1))
        $fatal(1, "tb_frame_check: maybe.txt lists the %s of window %0d, which %s does not",
               kind_name(int'(key & 1)), key >>> 1, path);
  endfunction

  // Tell whether a window may send a frame of a kind
  // Without kinds.txt the window frame may always be sent, and the event
  // frame only when the model lists it.
  function automatic bit may_send(longint sequence_number, int kind);
    longint key = frame_key(sequence_number, kind);
    if (!window_kinds.exists(sequence_number))
      return kind == WINDOW_FRAME || expected.exists(key) || optional.exists(key);
    return !(window_kinds[sequence_number].frame[kind] inside {KIND_SUPPRESSED, KIND_NONE});
  endfunction

  // Say why the model does not list a frame
  function automatic string unlisted_reason(longint sequence_number, int kind);
    if (!windows.exists(sequence_number) && !window_kinds.exists(sequence_number)) return "has no such window";
    if (!window_kinds.exists(sequence_number))
      return may_send(sequence_number, kind) ? "drops it" : "does not send it";
    case (window_kinds[sequence_number].frame[kind])
      KIND_DROPPED:    return "drops it";
      KIND_SUPPRESSED: return "suppresses it in EVENTS mode";
      KIND_NONE:       return $sformatf("sends none with capture %s in %s mode",
                                        window_kinds[sequence_number].capture ? "on" : "off",
                                        window_kinds[sequence_number].select);
      default:         return "does not list it";
    endcase
  endfunction

  // Tell whether a received frame is left unchecked
  // With kinds.txt every window of the model is judged, and only a frame past
  // them or one whose records the model cannot know is left alone. Without
  // it, frames past the last listed one are left alone.
  function automatic bit unjudged(longint sequence_number, int kind);
    if (window_kinds.exists(sequence_number)) return window_kinds[sequence_number].frame[kind] == KIND_OPEN;
    return sequence_number > last_expected[kind];
  endfunction

  // Load expected frames and windows
  // maybe.txt holds frames that the model cannot tell sent from dropped,
  // because the run ends near them. Each is compared if it arrives.
  initial begin
    automatic string dir = case_dir();
    int counts[KINDS];
    int optional_counts[KINDS];
    last_expected[WINDOW_FRAME] = -1;
    last_expected[EVENT_FRAME] = -1;
    retuned_minimum = json_int(case_json(), "retuned_events_min", 0);
    load_frames({dir, "/expected.txt"}, 1, expected);
    load_frames({dir, "/maybe.txt"}, 0, optional);
    have_windows = load_windows({dir, "/windows.txt"}, windows) >= 0;

    // Read what the model makes of each window
    have_kinds = load_kinds({dir, "/kinds.txt"}) >= 0;
    if (have_kinds) check_kinds({dir, "/kinds.txt"});
    else if (KINDS_REQUIRED) $fatal(1, "tb_frame_check: cannot open %s/kinds.txt", dir);

    // Open the capture of received frames
    begin
      string path;
      if (!$value$plusargs("frames_out=%s", path)) path = {dir, "/received.txt"};
      capture = $fopen(path, "w");
      if (capture == 0) $display("tb_frame_check: cannot write %s, frames are not captured", path);
    end

    // Report what the model lists
    for (int kind = 0; kind < KINDS; kind++) begin
      counts[kind] = 0;
      optional_counts[kind] = 0;
    end
    foreach (expected[key]) counts[int'(key & 1)]++;
    foreach (optional[key]) optional_counts[int'(key & 1)]++;
    $display("tb_frame_check: %0d expected and %0d optional frames up to sequence number %0d, %0d windows",
             counts[WINDOW_FRAME], optional_counts[WINDOW_FRAME], last_expected[WINDOW_FRAME], windows.num());
    if (last_expected[EVENT_FRAME] >= 0)
      $display("tb_frame_check: %0d expected and %0d optional event frames up to sequence number %0d, E_max %0d",
               counts[EVENT_FRAME], optional_counts[EVENT_FRAME], last_expected[EVENT_FRAME], EVENT_LIMIT);
    if (have_kinds) begin
      automatic int capture_on = 0;
      automatic int suppressing = 0;
      automatic int dropped[KINDS] = '{0, 0};
      foreach (window_kinds[sequence_number]) begin
        capture_on += int'(window_kinds[sequence_number].capture);
        suppressing += int'(window_kinds[sequence_number].frame[WINDOW_FRAME] == KIND_SUPPRESSED);
        for (int kind = 0; kind < KINDS; kind++)
          dropped[kind] += int'(window_kinds[sequence_number].frame[kind] == KIND_DROPPED);
      end
      $display("tb_frame_check: kinds of %0d windows, capture on in %0d, %0d window frames suppressed",
               window_kinds.num(), capture_on, suppressing);
      $display("tb_frame_check: %0d window frames and %0d event frames dropped for certain", dropped[WINDOW_FRAME],
               dropped[EVENT_FRAME]);
    end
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

  // Capture the frame in the layout of expected.txt
  task automatic capture_frame(longint sequence_number, int size);
    if (capture != 0 && final_segment) begin
      $fwrite(capture, "%0d ", sequence_number);
      for (int i = 0; i < size; i++) $fwrite(capture, "%02x", frame_bytes[i]);
      $fwrite(capture, "\n");
    end
  endtask

  // Recompute the CRC and check the beat count
  task automatic check_crc(int size, string tag);
    logic [31:0] crc = 32'hFFFF_FFFF;
    if (16 * frame_beats != size)
      fault($sformatf("%s: %0d beats with record format %0d in byte 21", tag, frame_beats, frame_bytes[21]));
    for (int i = 0; i < size - 4; i++) crc = crc32_byte(crc, frame_bytes[i]);
    crc = ~crc;
    if (crc !== 32'(field(size - 4, 4)))
      fault($sformatf("%s: CRC 0x%08h in the frame, 0x%08h computed", tag, 32'(field(size - 4, 4)), crc));
  endtask

  // Check the order of both kinds
  // Frames leave in window order, and a window's frame before its event frame.
  task automatic check_order(longint sequence_number, int kind, string tag);
    longint key = frame_key(sequence_number, kind);
    if (received.exists(key)) begin
      fault($sformatf("%s: sequence number received twice", tag));
    end else if (previous[kind] >= 0 && sequence_number < previous[kind]) begin
      fault($sformatf("%s: sequence number after %0d", tag, previous[kind]));
    end else if (key < previous_key) begin
      fault($sformatf("%s: leaves after the %s of window %0d", tag, kind_name(int'(previous_key & 1)),
                      previous_key >>> 1));
    end
    received[key] = 1;
    received_count[kind]++;
    previous[kind] = sequence_number;
    if (key > previous_key) previous_key = key;
    if (sequence_number > highest[kind]) highest[kind] = sequence_number;
  endtask

  // Compare with the model bit for bit
  task automatic compare_with_model(longint sequence_number, int kind, int size, string tag);
    longint key = frame_key(sequence_number, kind);
    if (!expected.exists(key) && !optional.exists(key)) begin
      fault($sformatf("%s: unexpected %s, the model %s", tag, kind_name(kind), unlisted_reason(sequence_number, kind)));
    end else begin
      string text = expected.exists(key) ? expected[key] : optional[key];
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
      else if (text.len() == 2 * size) matched[kind]++;
    end
  endtask

  // Check the window against the model's truth
  task automatic check_window(longint sequence_number, string tag);
    longint     epoch = longint'(field(4, 4));
    longint     length = longint'(field(16, 2));
    logic [7:0] flags = frame_bytes[20];
    if (!have_windows) return;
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
  endtask

  // Check one received window frame
  // Record format 1 has 12-byte records: I, Q, the flag byte, a zero byte
  // and the offset in force, which never exceeds the bound of 1,023 bins.
  task automatic check_window_frame();
    longint      sequence_number = longint'(field(0, 4));
    longint      tone_count = longint'(field(18, 2));
    logic [7:0]  flags = frame_bytes[20];
    bit          tracked = frame_bytes[21] == 8'd1;
    int          record = tracked ? 12 : 9;
    int          size = tracked ? TRACKED_BYTES : PLAIN_BYTES;
    string       tag = $sformatf("frame %0d (last beat in cycle %0d)", sequence_number, frame_cycle);

    capture_frame(sequence_number, size);
    check_crc(size, tag);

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
    for (int i = 32 + record * TONES; i < size - 4; i++)
      if (frame_bytes[i] != 0) fault($sformatf("%s: trailer byte %0d is 0x%02h", tag, i, frame_bytes[i]));
    if (tracked) tracked_frames++;

    // Keep the header for the window's event frame
    begin
      logic [8 * HEADER_BYTES - 1:0] header;
      for (int i = 0; i < HEADER_BYTES; i++) header[8 * i +: 8] = frame_bytes[i];
      window_headers[sequence_number] = header;
    end

    check_order(sequence_number, WINDOW_FRAME, tag);
    if (unjudged(sequence_number, WINDOW_FRAME)) begin
      ignored[WINDOW_FRAME]++;
      return;
    end
    compare_with_model(sequence_number, WINDOW_FRAME, size, tag);
    check_window(sequence_number, tag);
  endtask

  // Check the events of an event frame
  // Every completed window passes its records through capture, so a pulse of
  // n records that ends in window S was triggered in window S - n + 1. Events
  // are held in tone order, one a tone at most. A sent coincident event shows
  // that the veto was off for the window, so no event can then be vetoed.
  task automatic check_events(longint sequence_number, int events, longint vetoed, string tag);
    int previous_tone = -1;
    for (int k = 0; k < events; k++) begin
      int          base = 32 + EVENT_BYTES * k;
      logic [15:0] word = 16'(field(base, 2));
      int          tone = int'(word[9:0]);
      longint      trigger = longint'(field(base + 2, 2));
      int          length = int'(frame_bytes[base + 4]);
      int          peak_position = int'(frame_bytes[base + 5]);
      longint      peak = longint'(field(base + 6, 2));
      longint      area = longint'(field(base + 8, 4));
      string       name = $sformatf("%s: event %0d (tone %0d)", tag, k, tone);
      events_seen++;
      for (int b = 0; b < 4; b++) if (word[12 + b]) event_bits_seen[b]++;
      if (tone >= TONES || word[11:10] != 2'b00)
        fault($sformatf("%s: tone word 0x%04h", name, word));
      if (tone <= previous_tone) fault($sformatf("%s: after tone %0d", name, previous_tone));
      if (length < 2 || peak_position >= length)
        fault($sformatf("%s: length %0d with the peak at record %0d", name, length, peak_position));
      if (trigger != ((sequence_number - longint'(length) + 1) & 64'hFFFF))
        fault($sformatf("%s: trigger window %0d for %0d records ending in window %0d", name, trigger, length,
                        sequence_number));
      if (peak == 0 || peak > area) fault($sformatf("%s: peak %0d and area %0d", name, peak, area));
      if (word[15] && vetoed != 0)
        fault($sformatf("%s: coincident and sent in a window with %0d vetoed events", name, vetoed));
      previous_tone = tone;
    end
  endtask

  // Check one received event frame
  task automatic check_event_frame();
    longint      sequence_number = longint'(field(0, 4));
    longint      tone_count = longint'(field(18, 2));
    logic [7:0]  flags = frame_bytes[20];
    int          events = int'(field(24, 2));
    longint      lost = longint'(field(26, 2));
    longint      vetoed = longint'(field(28, 2));
    longint      triggers = longint'(field(30, 2));
    int          size;
    string       tag = $sformatf("event frame %0d (last beat in cycle %0d)", sequence_number, frame_cycle);

    // Cut a count above the limit, as the sink does
    if (events > EVENT_LIMIT) begin
      fault($sformatf("%s: %0d events, a window holds %0d", tag, events, EVENT_LIMIT));
      events = EVENT_LIMIT;
    end
    size = frame_size(FORMAT_EVENTS, events, TONES);

    capture_frame(sequence_number, size);
    check_crc(size, tag);

    // Check the header and the counts
    if (tone_count != longint'(TONES)) fault($sformatf("%s: tone count %0d, build has %0d", tag, tone_count, TONES));
    if (flags[7:3] != 0) fault($sformatf("%s: reserved header bits set", tag));
    if (longint'(events) + vetoed > longint'(EVENT_LIMIT)
        || (lost != 0 && longint'(events) + vetoed != longint'(EVENT_LIMIT)))
      fault($sformatf("%s: %0d sent, %0d vetoed and %0d lost of at most %0d", tag, events, vetoed, lost, EVENT_LIMIT));
    if (triggers > longint'(TONES)) fault($sformatf("%s: %0d triggers", tag, triggers));
    if (window_headers.exists(sequence_number)) begin
      for (int i = 0; i < HEADER_BYTES; i++)
        if (i != 21 && frame_bytes[i] !== window_headers[sequence_number][8 * i +: 8])
          fault($sformatf("%s: header byte %0d is 0x%02h, in the window frame 0x%02h", tag, i, frame_bytes[i],
                          window_headers[sequence_number][8 * i +: 8]));
    end
    check_events(sequence_number, events, vetoed, tag);
    for (int i = 32 + EVENT_BYTES * events; i < size - 4; i++)
      if (frame_bytes[i] != 0) fault($sformatf("%s: trailer byte %0d is 0x%02h", tag, i, frame_bytes[i]));

    check_order(sequence_number, EVENT_FRAME, tag);
    if (unjudged(sequence_number, EVENT_FRAME)) begin
      ignored[EVENT_FRAME]++;
      return;
    end
    compare_with_model(sequence_number, EVENT_FRAME, size, tag);
    check_window(sequence_number, tag);
  endtask

  // Count the windows of a kind on both sides of the highest one received
  // Windows that may not send the kind are counted apart as suppressed.
  task automatic count_windows(int kind, output longint below, output longint later, output longint suppressed);
    below = 0;
    later = 0;
    suppressed = 0;
    foreach (windows[sequence_number]) begin
      if (!may_send(sequence_number, kind)) begin
        if (sequence_number <= highest[kind]) suppressed++;
      end else if (sequence_number > highest[kind]) begin
        later++;
      end else begin
        below++;
      end
    end
  endtask

  // Check the drop count against the gaps
  // Windows completed after the highest received one may already be counted
  // as dropped, so those widen the accepted range upwards only.
  task automatic check_drops();
    longint below;
    longint missing;
    longint later;
    longint suppressed;
    count_windows(WINDOW_FRAME, below, later, suppressed);
    missing = (highest[WINDOW_FRAME] < 0) ? 0 : highest[WINDOW_FRAME] + 1 - longint'(received_count[WINDOW_FRAME])
              - suppressed;
    $display("tb_frame_check: %0d sequence numbers missing up to %0d, DROPS reads %0d, %0d windows after it",
             missing, highest[WINDOW_FRAME], drops_value, later);
    if (suppressed > 0)
      $display("tb_frame_check: %0d window frames up to %0d suppressed in EVENTS mode", suppressed,
               highest[WINDOW_FRAME]);
    if (longint'(drops_value) < missing || longint'(drops_value) > missing + later)
      fault($sformatf("DROPS reads %0d but %0d sequence numbers up to %0d are missing",
                      drops_value, missing, highest[WINDOW_FRAME]));
  endtask

  // Check the event frame drop count the same way
  task automatic check_capture_drops();
    longint below;
    longint missing;
    longint later;
    longint suppressed;
    count_windows(EVENT_FRAME, below, later, suppressed);
    missing = below - longint'(received_count[EVENT_FRAME]);
    $display("tb_frame_check: %0d event frames missing up to %0d, CAPTURE_DROPS reads %0d, %0d windows after it",
             missing, highest[EVENT_FRAME], capture_drops_value, later);
    if (longint'(capture_drops_value) < missing || longint'(capture_drops_value) > missing + later)
      fault($sformatf("CAPTURE_DROPS reads %0d but %0d event frames up to %0d are missing",
                      capture_drops_value, missing, highest[EVENT_FRAME]));
  endtask

  // Check that every expected frame arrived
  task automatic check_missing();
    foreach (expected[key])
      if (!received.exists(key))
        fault($sformatf("%s %0d expected but not received", kind_name(int'(key & 1)), key >>> 1));
    $display("tb_frame_check: %0d frames matched the model, %0d received past the expected ones, %0d in record format 1",
             matched[WINDOW_FRAME], ignored[WINDOW_FRAME], tracked_frames);
    if (received_count[EVENT_FRAME] > 0 || last_expected[EVENT_FRAME] >= 0)
      $display("tb_frame_check: %0d event frames matched the model, %0d events in all, %0d received past the expected ones",
               matched[EVENT_FRAME], events_seen, ignored[EVENT_FRAME]);
    if (received_count[EVENT_FRAME] > 0)
      $display("tb_frame_check: %0d truncated, %0d flagged, %0d retuned and %0d coincident events",
               event_bits_seen[0], event_bits_seen[1], event_bits_seen[2], event_bits_seen[3]);
    if (longint'(event_bits_seen[2]) < retuned_minimum)
      fault($sformatf("%0d retuned events received, the case needs %0d", event_bits_seen[2], retuned_minimum));
    if (received_count[EVENT_FRAME] > 0 && !capture_drops_checked)
      fault($sformatf("%0d event frames received, but CAPTURE_DROPS was never read", received_count[EVENT_FRAME]));
    if (open_frames > 0)
      $display("tb_frame_check: %0d of them with %0d hex digits left open, which only the post-run check judges",
               open_frames, open_digits);
  endtask

  always @(posedge clk) begin
    if (!active) begin
      if (received.num() > 0)
        $display("tb_frame_check: reset after %0d frames, %0d of them matched the model", received.num(),
                 matched[WINDOW_FRAME] + matched[EVENT_FRAME]);
      received.delete();
      window_headers.delete();
      for (int kind = 0; kind < KINDS; kind++) begin
        received_count[kind] = 0;
        highest[kind] = -1;
        previous[kind] = -1;
        matched[kind] = 0;
        ignored[kind] = 0;
      end
      previous_key = -1;
      open_frames = 0;
      open_digits = 0;
      tracked_frames = 0;
      events_seen = 0;
      for (int b = 0; b < 4; b++) event_bits_seen[b] = 0;
      drops_checked = 0;
      capture_drops_checked = 0;
    end else begin
      if (frame_strobe) begin
        if (frame_bytes[21] == 8'(FORMAT_EVENTS)) check_event_frame();
        else check_window_frame();
      end
      if (final_segment && drops_valid && !drops_checked) begin
        check_drops();
        drops_checked = 1;
      end
      if (final_segment && capture_drops_valid && !capture_drops_checked) begin
        check_capture_drops();
        capture_drops_checked = 1;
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
    previous_key = -1;
    for (int kind = 0; kind < KINDS; kind++) begin
      received_count[kind] = 0;
      highest[kind] = -1;
      previous[kind] = -1;
      matched[kind] = 0;
      ignored[kind] = 0;
    end
  end

endmodule
