// Quality monitor unit testbench

module tb_qmon;
  import tbx_pkg::*;
  import tb_unit_pkg::*;

  localparam cfg_t CFG = CFG_SMALL;
  localparam int unsigned TONES = CFG.tones;
  localparam int DRAIN_CYCLES = 256;
  localparam int MISMATCH_PRINTS = 20;
  localparam int PROGRESS = 50000;
  localparam int LATENCY = 10;
  localparam int LOSS_LIMIT = LATENCY;

  typedef struct {
    logic     rst_n;
    mon_cfg_t cfg;
    rec_t     rec;
  } stimulus_t;

  typedef struct {
    int   segment;
    rec_t rec;
    int   events;
  } expected_t;

  logic        clk;
  // The assertions sample the reset that the flops take asynchronously
  /* verilator lint_off SYNCASYNCNET */
  logic        rst_n;
  /* verilator lint_on SYNCASYNCNET */
  mon_cfg_t    cfg;
  rec_t        in;
  rec_t        out;
  mon_events_t events;

  stimulus_t   stimulus[$];
  expected_t   expected[$];
  int          segment_first[$];
  int          segment_events[$];
  string       vectors;
  int          received_file;

  // Progress of the check
  longint      cycle;
  int          segment;
  int          position;
  int          sent_in_segment;
  int          received_in_segment;
  int          events_in_segment;
  int          errors;
  int          matched;
  int          resets;
  longint      edges;
  longint      entered[$];

  tbx_qmon #(
      .CFG  (CFG),
      .req_t(rec_t),
      .rsp_t(rec_t)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .in    (in),
      .out   (out),
      .events(events)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Split a vector line into its hex fields
  function automatic void split_fields(string text, ref logic [63:0] field[$]);
    logic [63:0] value;
    logic [ 7:0] character;
    bit          inside_field;
    field.delete();
    value = '0;
    inside_field = 1'b0;
    for (int index = 0; index <= text.len(); index++) begin
      character = (index < text.len()) ? text[index] : 8'h20;
      if (character >= "0" && character <= "9") begin
        value = {value[59:0], 4'(character - "0")};
        inside_field = 1'b1;
      end else if ((character >= "a" && character <= "f") || (character >= "A" && character <= "F")) begin
        value = {value[59:0], 4'((character | 8'h20) - "a" + 10)};
        inside_field = 1'b1;
      end else if (character == 8'h20 || character == 8'h09 || character == 8'h0a || character == 8'h0d) begin
        if (inside_field) field.push_back(value);
        value = '0;
        inside_field = 1'b0;
      end else begin
        $fatal(1, "tb_qmon: bad character in vector line: %s", text);
      end
    end
  endfunction

  // Load the stimulus and the expected records
  // A line may end with two more fields, the header's record format and the record's offset, and
  // then two more, the record's pulse bit and the header's capture tag. Fields left out are zero.
  task automatic load_vectors();
    int fd;
    int line_number;
    string text;
    logic [63:0] field[$];

    fd = open_vectors("tb_qmon", {vectors, "/stimulus.txt"});
    line_number = 0;
    while ($fgets(text, fd) > 0) begin
      stimulus_t entry;
      split_fields(text, field);
      if (field.size() == 0) continue;
      line_number++;
      if (field.size() != 21 && field.size() != 23 && field.size() != 25)
        $fatal(1, "tb_qmon: stimulus.txt line %0d has %0d fields", line_number, field.size());
      while (field.size() < 25) field.push_back('0);
      entry.rst_n = field[0][0];
      entry.cfg.enable = field[1][0];
      entry.cfg.substitute = field[2][0];
      entry.cfg.k = field[3][3:0];
      entry.cfg.mean_shift = field[4][3:0];
      entry.cfg.var_shift = field[5][3:0];
      entry.cfg.warmup = field[6][7:0];
      entry.cfg.restart = field[7][7:0];
      entry.rec.valid = field[8][0];
      entry.rec.first = field[9][0];
      entry.rec.last = field[10][0];
      entry.rec.hdr.seq = field[11][31:0];
      entry.rec.hdr.timestamp = field[12];
      entry.rec.hdr.epoch = field[13][31:0];
      entry.rec.hdr.n = field[14][15:0];
      entry.rec.hdr.win_flags = field[15][7:0];
      entry.rec.hdr.sweep = field[16][15:0];
      entry.rec.hdr.first = field[17][0];
      entry.rec.hdr.format = field[21][0];
      entry.rec.i = field[18][31:0];
      entry.rec.q = field[19][31:0];
      entry.rec.flags = field[20][7:0];
      entry.rec.offset = field[22][RECORD_OFFSET_BITS-1:0];
      entry.rec.pulse = field[23][0];
      entry.rec.hdr.capture = capture_tag_t'(field[24][$bits(capture_tag_t)-1:0]);
      stimulus.push_back(entry);
    end
    $fclose(fd);

    fd = open_vectors("tb_qmon", {vectors, "/expected.txt"});
    line_number = 0;
    while ($fgets(text, fd) > 0) begin
      expected_t entry;
      split_fields(text, field);
      if (field.size() == 0) continue;
      line_number++;
      if (field.size() != 14 && field.size() != 16 && field.size() != 18)
        $fatal(1, "tb_qmon: expected.txt line %0d has %0d fields", line_number, field.size());
      while (field.size() < 18) field.push_back('0);
      entry.segment = int'(field[0]);
      entry.rec.valid = 1'b1;
      entry.rec.first = field[1][0];
      entry.rec.last = field[2][0];
      entry.rec.hdr.seq = field[3][31:0];
      entry.rec.hdr.timestamp = field[4];
      entry.rec.hdr.epoch = field[5][31:0];
      entry.rec.hdr.n = field[6][15:0];
      entry.rec.hdr.win_flags = field[7][7:0];
      entry.rec.hdr.sweep = field[8][15:0];
      entry.rec.hdr.first = field[9][0];
      entry.rec.hdr.format = field[14][0];
      entry.rec.i = field[10][31:0];
      entry.rec.q = field[11][31:0];
      entry.rec.flags = field[12][7:0];
      entry.rec.offset = field[15][RECORD_OFFSET_BITS-1:0];
      entry.rec.pulse = field[16][0];
      entry.rec.hdr.capture = capture_tag_t'(field[17][$bits(capture_tag_t)-1:0]);
      entry.events = int'(field[13]);
      while (segment_first.size() <= entry.segment) begin
        segment_first.push_back(expected.size());
        segment_events.push_back(0);
      end
      segment_events[entry.segment] += entry.events;
      expected.push_back(entry);
    end
    $fclose(fd);
    if (stimulus.size() == 0 || expected.size() == 0)
      $fatal(1, "tb_qmon: %0d stimulus lines and %0d expected records loaded from %s", stimulus.size(),
             expected.size(), vectors);
    segment_first.push_back(expected.size());
    $display("tb_qmon: %0d stimulus cycles, %0d expected records in %0d segments, %0d tones a frame",
             stimulus.size(), expected.size(), segment_first.size() - 1, TONES);
  endtask

  // Report a fault
  function automatic void fault(string message);
    errors++;
    if (errors <= MISMATCH_PRINTS) $display("ERROR tb_qmon: %s", message);
  endfunction

  // Describe a record
  function automatic string describe(rec_t rec);
    return $sformatf(
        "seq %0d epoch %0d first %b last %b i %0d q %0d flags 0x%02h offset %0d pulse %b format %0d capture %0d",
        rec.hdr.seq, rec.hdr.epoch, rec.first, rec.last, $signed(rec.i), $signed(rec.q), rec.flags,
        $signed(rec.offset), rec.pulse, rec.hdr.format, rec.hdr.capture);
  endfunction

  // Close a segment at a reset or at the end
  function automatic void close_segment(bit final_segment);
    int expected_count = (segment + 1 < segment_first.size()) ?
        segment_first[segment + 1] - segment_first[segment] : 0;
    int expected_events = (segment < segment_events.size()) ? segment_events[segment] : 0;
    if (final_segment) begin
      if (received_in_segment != expected_count)
        fault($sformatf("segment %0d: %0d records received, %0d expected", segment, received_in_segment,
                        expected_count));
      if (events_in_segment != expected_events)
        fault($sformatf("segment %0d: %0d glitch events, %0d expected", segment, events_in_segment,
                        expected_events));
    end else begin
      if (sent_in_segment - received_in_segment > LOSS_LIMIT)
        fault($sformatf("segment %0d: %0d records sent before the reset, only %0d came out", segment,
                        sent_in_segment, received_in_segment));
      if (events_in_segment > expected_events)
        fault($sformatf("segment %0d: %0d glitch events before the reset, at most %0d expected", segment,
                        events_in_segment, expected_events));
    end
    $display("tb_qmon: segment %0d closed, %0d records sent, %0d received, %0d glitch events", segment,
             sent_in_segment, received_in_segment, events_in_segment);
  endfunction

  // Compare every output record in order
  // A record driven in cycle c must be on the output in cycle c + 10.
  always @(posedge clk) begin
    int index;
    edges++;
    if (rst_n !== 1'b1) begin
      entered.delete();
      // A reset already low at time zero gives no falling edge, so some simulators clear the
      // flops only at the first clock edge; check from the second edge on
      if (edges > 1 && out.valid !== 1'b0) fault($sformatf("out.valid %b in reset, cycle %0d", out.valid, cycle));
      if (edges > 1 && events.glitch !== 1'b0)
        fault($sformatf("glitch event %b in reset, cycle %0d", events.glitch, cycle));
    end else begin
      if (out.valid === 1'bx || events.glitch === 1'bx)
        fault($sformatf("unknown out.valid or glitch event in cycle %0d", cycle));
      if (events.glitch === 1'b1) events_in_segment++;
      if (in.valid === 1'b1) entered.push_back(edges);
      if (out.valid === 1'b1) begin
        if (entered.size() == 0) fault($sformatf("cycle %0d: record out with none in flight", cycle));
        else if (edges - entered[0] != LATENCY)
          fault($sformatf("cycle %0d: record out %0d cycles after it entered, expected %0d", cycle,
                          edges - entered[0], LATENCY));
        if (entered.size() > 0) void'(entered.pop_front());
        index = segment_first[segment] + received_in_segment;
        if (received_file != 0)
          $fwrite(received_file, "%0d %0d %0d %0d %0d %0d %02h\n", segment, out.hdr.seq, out.hdr.epoch,
                  out.first, $signed(out.i), $signed(out.q), out.flags);
        if (segment + 1 >= segment_first.size() || index >= segment_first[segment + 1]) begin
          fault($sformatf("cycle %0d: record beyond the %0d expected in segment %0d: %s", cycle,
                          received_in_segment, segment, describe(out)));
        end else if (out !== expected[index].rec) begin
          fault($sformatf("cycle %0d: record %0d of segment %0d\n    expected %s\n    seen     %s", cycle,
                          received_in_segment, segment, describe(expected[index].rec), describe(out)));
          if (out.hdr !== expected[index].rec.hdr) $display("    the headers differ");
        end else begin
          matched++;
        end
        received_in_segment++;
      end
    end
  end

  // Drive the stimulus one line a cycle
  initial begin
    bit was_reset;
    errors = 0;
    edges = 0;
    matched = 0;
    resets = 0;
    segment = 0;
    sent_in_segment = 0;
    received_in_segment = 0;
    events_in_segment = 0;
    vectors = vector_folder("tb_qmon");
    load_vectors();
    received_file = $fopen({vectors, "/received.txt"}, "w");

    // Reset from power-up
    cycle = 0;
    in = '0;
    cfg = stimulus.size() > 0 ? stimulus[0].cfg : '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    was_reset = 0;

    foreach (stimulus[line]) begin
      @(posedge clk);
      #1;
      cycle = line;
      if (stimulus[line].rst_n == 1'b0 && !was_reset) begin
        close_segment(0);
        segment++;
        resets++;
        sent_in_segment = 0;
        received_in_segment = 0;
        events_in_segment = 0;
      end
      was_reset = !stimulus[line].rst_n;
      rst_n = stimulus[line].rst_n;
      cfg = stimulus[line].cfg;
      in = stimulus[line].rec;
      if (stimulus[line].rst_n && stimulus[line].rec.valid) sent_in_segment++;
      if (line > 0 && line % PROGRESS == 0)
        $display("tb_qmon: cycle %0d, %0d records matched, %0d faults", line, matched, errors);
    end

    // Drain the pipeline
    @(posedge clk);
    #1 in = '0;
    repeat (DRAIN_CYCLES) @(posedge clk);
    close_segment(1);
    if (received_file != 0) $fclose(received_file);
    $display("tb_qmon: %0d records matched the model, %0d resets, %0d faults", matched, resets, errors);
    if (errors != 0) $fatal(1, "tb_qmon: %0d faults", errors);
    $display("PASS tb_qmon");
    $finish;
  end

endmodule
