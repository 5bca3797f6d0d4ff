// Testbench helpers

package tb_pkg;

  // Parse a hex digit, -1 when not one
  function automatic int hex_digit(byte ch);
    if (ch >= "0" && ch <= "9") return int'(ch) - int'("0");
    if (ch >= "a" && ch <= "f") return int'(ch) - int'("a") + 10;
    if (ch >= "A" && ch <= "F") return int'(ch) - int'("A") + 10;
    return -1;
  endfunction

  // Parse a hex number with or without 0x
  function automatic longint unsigned parse_hex(string text);
    longint unsigned value = 0;
    int start = 0;
    if (text.len() > 2 && text.getc(0) == "0" && (text.getc(1) == "x" || text.getc(1) == "X"))
      start = 2;
    for (int i = start; i < text.len(); i++) begin
      int digit = hex_digit(text.getc(i));
      if (digit < 0) break;
      value = (value << 4) | longint'(digit);
    end
    return value;
  endfunction

  // Parse a decimal number, or hex when prefixed with 0x
  function automatic longint parse_int(string text);
    longint value = 0;
    bit negative = 0;
    int start = 0;
    if (text.len() > 2 && text.getc(0) == "0" && (text.getc(1) == "x" || text.getc(1) == "X"))
      return longint'(parse_hex(text));
    if (text.len() > 0 && text.getc(0) == "-") begin
      negative = 1;
      start = 1;
    end
    for (int i = start; i < text.len(); i++) begin
      byte ch = text.getc(i);
      if (ch < "0" || ch > "9") break;
      value = value * 10 + longint'(hex_digit(ch));
    end
    return negative ? -value : value;
  endfunction

  // Split a line into whitespace-separated words
  function automatic void split_words(string line, ref string words[$]);
    string word = "";
    words.delete();
    for (int i = 0; i < line.len(); i++) begin
      byte ch = line.getc(i);
      if (ch == 8'd32 || ch == 8'd9 || ch == 8'd10 || ch == 8'd13 || ch == ",") begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(ch)};
      end
    end
    if (word.len() > 0) words.push_back(word);
  endfunction

  // Tell whether a line holds nothing to read
  function automatic bit blank_line(string line);
    for (int i = 0; i < line.len(); i++) begin
      byte ch = line.getc(i);
      if (ch == "#") return 1;
      if (ch != 8'd32 && ch != 8'd9 && ch != 8'd10 && ch != 8'd13) return 0;
    end
    return 1;
  endfunction

  // Read a whole text file, empty when absent
  function automatic string read_text(string path);
    string text = "";
    string line;
    int fd = $fopen(path, "r");
    if (fd == 0) return "";
    while ($fgets(line, fd) > 0) text = {text, line};
    $fclose(fd);
    return text;
  endfunction

  // Find an integer key in the case description
  // The scan is textual and takes the first occurrence of the key, so keys
  // used this way must be unique names at any depth of the JSON file.
  function automatic longint json_int(string text, string key, longint fallback);
    string quoted = {"\"", key, "\""};
    int n = quoted.len();
    for (int i = 0; i + n <= text.len(); i++) begin
      if (text.substr(i, i + n - 1) == quoted) begin
        int j = i + n;
        string digits = "";
        while (j < text.len() && (text.getc(j) == 8'd32 || text.getc(j) == ":" || text.getc(j) == 8'd9)) j++;
        while (j < text.len() && (text.getc(j) == "-" || (text.getc(j) >= "0" && text.getc(j) <= "9"))) begin
          digits = {digits, string'(text.getc(j))};
          j++;
        end
        if (digits.len() == 0) return fallback;
        return parse_int(digits);
      end
    end
    return fallback;
  endfunction

  // Get the case directory from +case, or +vectors in a unit testbench
  function automatic string case_dir();
    string dir;
    if (!$value$plusargs("case=%s", dir) && !$value$plusargs("vectors=%s", dir)) dir = ".";
    return dir;
  endfunction

  // Name the case after its directory
  function automatic string case_name();
    string name = case_dir();
    while (name.len() > 1 && name.getc(name.len() - 1) == "/") name = name.substr(0, name.len() - 2);
    for (int i = name.len() - 1; i > 0; i--)
      if (name.getc(i - 1) == "/") return name.substr(i, name.len() - 1);
    return name;
  endfunction

  // Read the case description
  // The case generator does not copy the JSON file, so the testbench falls
  // back to the source of the same name under dv/tests/cases.
  function automatic string case_json();
    string text = read_text({case_dir(), "/case.json"});
    if (text.len() == 0) text = read_text({"dv/tests/cases/", case_name(), ".json"});
    return text;
  endfunction

  // Get an integer plusarg, fallback when absent
  function automatic longint plusarg_int(string name, longint fallback);
    string text;
    if ($value$plusargs({name, "=%s"}, text)) return parse_int(text);
    return fallback;
  endfunction

  // Update a reflected CRC-32 with one byte
  function automatic logic [31:0] crc32_byte(logic [31:0] crc, logic [7:0] data);
    crc = crc ^ {24'h0, data};
    for (int bit_index = 0; bit_index < 8; bit_index++)
      crc = crc[0] ? ((crc >> 1) ^ 32'hEDB88320) : (crc >> 1);
    return crc;
  endfunction

  // Saturate to 16 bits signed
  function automatic logic [15:0] sat16(longint value, output bit clipped);
    clipped = 0;
    if (value > 32767) begin
      clipped = 1;
      return 16'h7FFF;
    end
    if (value < -32768) begin
      clipped = 1;
      return 16'h8000;
    end
    return value[15:0];
  endfunction

  // Frame kinds and sizes
  // Byte 21 of a frame holds the record format of a window frame (0 or 1),
  // or 2 for an event frame, whose length follows from E in bytes 24 to 25.
  localparam int FORMAT_PLAIN = 0;
  localparam int FORMAT_TRACKED = 1;
  localparam int FORMAT_EVENTS = 2;
  localparam int EVENT_BYTES = 16;

  function automatic int event_limit(int tones);
    return (tones == 1024) ? 256 : (tones == 64) ? 16 : tones / 4;
  endfunction

  function automatic int frame_size(int format, int events, int tones);
    if (format == FORMAT_EVENTS) return 16 * (3 + events);
    if (format == FORMAT_TRACKED) return 16 * (3 + 3 * tones / 4);
    return 16 * (3 + 9 * tones / 16);
  endfunction

  // Register offsets
  function automatic int register_address(string name);
    case (name)
      "ID":                  return 'h000;
      "CONFIG":              return 'h004;
      "CONTROL":             return 'h008;
      "STATUS":              return 'h00C;
      "ERROR":               return 'h010;
      "N_NEXT":              return 'h014;
      "N_ACTIVE":            return 'h018;
      "N_PENDING":           return 'h01C;
      "COMMIT":              return 'h020;
      "EPOCH":               return 'h024;
      "DELAY":               return 'h028;
      "HEADROOM":            return 'h02C;
      "FE_CONTROL":          return 'h030;
      "IQ_GAIN":             return 'h034;
      "IQ_PHASE":            return 'h038;
      "DC_RE":               return 'h03C;
      "DC_IM":               return 'h040;
      "COUNT_LO":            return 'h044;
      "COUNT_HI":            return 'h048;
      "CSUM_CLIPS":          return 'h080;
      "SYNTH_CLIPS":         return 'h084;
      "OVERRANGES":          return 'h088;
      "DROPS":               return 'h08C;
      "ABORTS":              return 'h090;
      "FRAMES":              return 'h094;
      "SATURATIONS":         return 'h098;
      "CAPTURE_MODE":        return 'h280;
      "CAPTURE_STATUS":      return 'h284;
      "CAPTURE_CONTROL":     return 'h288;
      "CAPTURE_TIMING":      return 'h28C;
      "CAPTURE_COINCIDENCE": return 'h290;
      "CAPTURE_TRIGGERS":    return 'h2A0;
      "CAPTURE_EVENTS":      return 'h2A4;
      "CAPTURE_LOST":        return 'h2A8;
      "CAPTURE_VETOED":      return 'h2AC;
      "CAPTURE_ABORTED":     return 'h2B0;
      "CAPTURE_TRUNCATED":   return 'h2B4;
      "CAPTURE_COINCIDENT":  return 'h2B8;
      "CAPTURE_DROPS":       return 'h2BC;
      default:               return -1;
    endcase
  endfunction

  // Window of the model with its truth columns
  typedef struct {
    longint start;
    longint length;
    longint delay;
    longint finish;
    int     flags;
    bit     over_range;
    bit     clip;
    bit     reconfiguration;
    longint epoch;
  } window_t;

  // Load windows.txt, keyed by sequence number
  function automatic int load_windows(string path, ref window_t entries[longint]);
    string line;
    string words[$];
    int line_number = 0;
    int fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while ($fgets(line, fd) > 0) begin
      window_t entry;
      line_number++;
      if (blank_line(line)) continue;
      split_words(line, words);
      if (words.size() < 9) $fatal(1, "tb: %s line %0d has %0d fields, expected 9", path, line_number, words.size());
      entry.start = parse_int(words[1]);
      entry.length = parse_int(words[2]);
      entry.delay = parse_int(words[3]);
      entry.finish = parse_int(words[4]);
      entry.flags = int'(parse_hex(words[5]));
      entry.over_range = parse_int(words[6]) != 0;
      entry.clip = parse_int(words[7]) != 0;
      entry.reconfiguration = parse_int(words[8]) != 0;
      entry.epoch = (words.size() > 9) ? parse_int(words[9]) : -1;
      entries[parse_int(words[0])] = entry;
    end
    $fclose(fd);
    return entries.num();
  endfunction

endpackage
