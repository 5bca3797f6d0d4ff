// One chip of the two-chip bench

module tb_chip #(
  parameter int    TONES = 64,
  parameter string CASE_ARG = "case_a"
) (
  input  logic         clk,
  input  logic         rst_n,
  input  logic         pps,
  input  logic         finish,
  output logic         active,
  output int           cycle,
  output logic [127:0] dac_data,
  output logic         apb_done,
  output int           errors,
  output int           frames,
  output longint       load_cycle
);
  import tb_pkg::*;

  localparam int PLAIN_BEATS = 3 + 9 * TONES / 16;
  localparam int TRACKED_BEATS = 3 + 3 * TONES / 4;
  localparam int FRAME_BYTES = 16 * TRACKED_BEATS;
  localparam int WAIT_LIMIT = 20000;

  string dir;
  string tag;

  // Cycle numbering
  logic [1:0] high_samples = 2'd0;
  int         next_cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_samples <= 2'd0;
      active <= 1'b0;
      cycle <= 0;
    end else if (!active) begin
      if (high_samples == 2'd1) begin
        active <= 1'b1;
        cycle <= 0;
      end
      high_samples <= high_samples + 2'd1;
    end else begin
      cycle <= cycle + 1;
    end
  end

  assign next_cycle = (active === 1'b1) ? cycle + 1 : (rst_n === 1'b1 && high_samples === 2'd1) ? 0 : -1;

  // Block in digital loopback
  logic         psel = 1'b0;
  logic         penable = 1'b0;
  logic         pwrite = 1'b0;
  logic [15:0]  paddr = '0;
  logic [31:0]  pwdata = '0;
  logic [31:0]  prdata;
  logic         pready;
  logic         pslverr;
  logic [127:0] axis_tdata;
  logic [15:0]  axis_tkeep;
  logic         axis_tlast;
  logic         axis_tvalid;

  tbx_top #(
    .CFG(TONES == 1024 ? tbx_pkg::CFG_PRODUCT : tbx_pkg::CFG_SMALL)
  ) dut (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .pstrb       (4'hF),
    .pprot       (3'h0),
    .prdata      (prdata),
    .pready      (pready),
    .pslverr     (pslverr),
    .dac_data    (dac_data),
    .adc_data    (128'h0),
    .adc_ovr     (4'h0),
    .axis_tdata  (axis_tdata),
    .axis_tkeep  (axis_tkeep),
    .axis_tlast  (axis_tlast),
    .axis_tvalid (axis_tvalid),
    .axis_tready (1'b1),
    .pps         (pps)
  );

  // Load the bus program and the expected frames
  typedef struct {
    int          when;
    bit          write;
    logic [15:0] address;
    logic [31:0] data;
    bit          error;
    logic [31:0] mask;
  } transfer_t;

  transfer_t    schedule[$];
  logic [127:0] dac_words[$];
  string        expected[longint];
  string     optional[longint];
  string     received[longint];

  function automatic void load_frames(string path, ref string table_of[longint]);
    string line;
    string words[$];
    int fd = $fopen(path, "r");
    if (fd == 0) return;
    while ($fgets(line, fd) > 0) begin
      if (blank_line(line)) continue;
      split_words(line, words);
      table_of[parse_int(words[0])] = words[1];
    end
    $fclose(fd);
  endfunction

  initial begin
    string line;
    string words[$];
    int fd;

    if (!$value$plusargs({CASE_ARG, "=%s"}, dir)) $fatal(1, "tb_chip: +%s=DIR is required", CASE_ARG);
    tag = CASE_ARG;
    fd = $fopen({dir, "/apb.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_chip %s: cannot open %s/apb.txt", tag, dir);
    while ($fgets(line, fd) > 0) begin
      transfer_t entry;
      if (blank_line(line)) continue;
      split_words(line, words);
      entry.when = int'(parse_int(words[0]));
      entry.write = words[1] == "W";
      entry.address = 16'(parse_hex(words[2]));
      entry.data = 32'(parse_hex(words[3]));
      entry.error = parse_int(words[4]) != 0;
      entry.mask = 32'(parse_hex(words[5]));
      schedule.push_back(entry);
    end
    $fclose(fd);
    load_frames({dir, "/expected.txt"}, expected);
    load_frames({dir, "/maybe.txt"}, optional);
    if (expected.num() == 0) $fatal(1, "tb_chip %s: the model expects no frame, the bench would check nothing", tag);

    // Load the model's DAC words and its first counter load
    fd = $fopen({dir, "/dac.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_chip %s: cannot open %s/dac.txt", tag, dir);
    while ($fgets(line, fd) > 0) begin
      if (blank_line(line)) continue;
      split_words(line, words);
      if (words[0].len() != 32) $fatal(1, "tb_chip %s: dac.txt line %0d is malformed", tag, dac_words.size() + 1);
      dac_words.push_back({64'(parse_hex(words[0].substr(0, 15))), 64'(parse_hex(words[0].substr(16, 31)))});
    end
    $fclose(fd);
    load_cycle = -1;
    fd = $fopen({dir, "/loads.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_chip %s: cannot open %s/loads.txt", tag, dir);
    if ($fgets(line, fd) > 0 && !blank_line(line)) begin
      split_words(line, words);
      load_cycle = parse_int(words[0]);
    end
    $fclose(fd);
    $display("tb_chip %s: %0d transfers, %0d expected frames, %0d DAC words, counter load in cycle %0d, from %s", tag,
             schedule.size(), expected.num(), dac_words.size(), load_cycle, dir);
  end

  // Report a fault
  function automatic void fault(string message);
    errors++;
    $display("ERROR tb_chip %s: %s", tag, message);
  endfunction

  // Replay the bus program
  int        position;
  int        wait_cycles;
  transfer_t current;
  logic      in_access;

  always @(posedge clk) begin
    bit free;
    if (next_cycle < 0) begin
      psel <= 1'b0;
      penable <= 1'b0;
      in_access <= 1'b0;
      position <= 0;
      apb_done <= 1'b0;
    end else begin
      free = !psel;

      // Finish the transfer in progress
      if (psel && !penable) begin
        penable <= 1'b1;
        in_access <= 1'b1;
        wait_cycles <= 0;
      end else if (in_access) begin
        if (pready) begin
          if (pslverr !== current.error)
            fault($sformatf("transfer of cycle %0d to 0x%04h: pslverr %b, expected %b", current.when,
                            current.address, pslverr, current.error));
          if (!current.write && ((prdata ^ current.data) & current.mask) != 0)
            fault($sformatf("read of cycle %0d from 0x%04h: 0x%08h, expected 0x%08h under mask 0x%08h",
                            current.when, current.address, prdata, current.data, current.mask));
          psel <= 1'b0;
          penable <= 1'b0;
          in_access <= 1'b0;
          free = 1;
        end else if (++wait_cycles > WAIT_LIMIT) begin
          $fatal(1, "tb_chip %s: transfer of cycle %0d waits for pready", tag, current.when);
        end
      end

      // Start the next one when due
      if (free && position < schedule.size()) begin
        if (schedule[position].when < next_cycle)
          $fatal(1, "tb_chip %s: schedule overrun at the transfer of cycle %0d", tag, schedule[position].when);
        if (schedule[position].when == next_cycle) begin
          current <= schedule[position];
          psel <= 1'b1;
          penable <= 1'b0;
          pwrite <= schedule[position].write;
          paddr <= schedule[position].address;
          pwdata <= schedule[position].write ? schedule[position].data : 32'h0;
          position <= position + 1;
        end
      end else if (free) begin
        apb_done <= 1'b1;
      end
    end
  end

  // Compare the DAC words with the model
  longint dac_checked = 0;
  int     dac_faults = 0;

  always @(negedge clk) begin
    if (active === 1'b1 && !finish && cycle < dac_words.size()) begin
      dac_checked++;
      if (dac_data !== dac_words[cycle]) begin
        dac_faults++;
        if (dac_faults <= 8)
          fault($sformatf("cycle %0d: DAC 0x%032h, model 0x%032h", cycle, dac_data, dac_words[cycle]));
        else
          errors++;
      end
    end
  end

  // Assemble and compare frames
  logic [7:0] frame[FRAME_BYTES];
  int         beat;
  int         beats = PLAIN_BEATS;
  int         tracked_frames = 0;

  function automatic string frame_text(int length);
    string text = "";
    for (int i = 0; i < length; i++) text = {text, $sformatf("%02x", frame[i])};
    return text;
  endfunction

  always @(posedge clk) begin
    if (!active) begin
      beat <= 0;
      received.delete();
      frames <= 0;
    end else if (axis_tvalid) begin
      for (int i = 0; i < 16; i++) frame[16 * beat + i] = axis_tdata[8 * i +: 8];

      // Take the frame length from the record format in header byte 21
      if (beat == 1) begin
        if (axis_tdata[47:40] > 8'd1) fault($sformatf("record format %0d", axis_tdata[47:40]));
        beats = axis_tdata[40] ? TRACKED_BEATS : PLAIN_BEATS;
      end
      if (axis_tlast != (beat == beats - 1)) fault($sformatf("tlast %b on beat %0d", axis_tlast, beat));
      if (axis_tkeep !== 16'hFFFF) fault($sformatf("tkeep 0x%04h on beat %0d", axis_tkeep, beat));
      if (axis_tlast || beat == beats - 1) begin
        longint sequence_number;
        string  text;
        sequence_number = longint'({frame[3], frame[2], frame[1], frame[0]});
        text = frame_text(16 * beats);
        if (beats == TRACKED_BEATS) tracked_frames++;
        received[sequence_number] = text;
        frames <= frames + 1;
        if (expected.exists(sequence_number)) begin
          if (text != expected[sequence_number]) fault($sformatf("frame %0d differs from the model", sequence_number));
        end else if (optional.exists(sequence_number)) begin
          if (text != optional[sequence_number]) fault($sformatf("frame %0d differs from the model", sequence_number));
        end else begin
          fault($sformatf("frame %0d is not in the model's frames", sequence_number));
        end
        beat <= 0;
      end else begin
        beat <= beat + 1;
      end
    end
  end

  // Check that every expected frame arrived
  always @(posedge finish) begin
    foreach (expected[sequence_number])
      if (!received.exists(sequence_number)) fault($sformatf("frame %0d expected but not received", sequence_number));
    if (dac_checked < dac_words.size())
      fault($sformatf("%0d of the model's %0d DAC words compared", dac_checked, dac_words.size()));
    $display("tb_chip %s: %0d frames received (%0d in record format 1), %0d expected, %0d DAC words compared, %0d differ",
             tag, received.num(), tracked_frames, expected.num(), dac_checked, dac_faults);
  end

  // Get a received frame, empty when absent
  function automatic string frame_of(longint sequence_number);
    return received.exists(sequence_number) ? received[sequence_number] : "";
  endfunction

  initial errors = 0;

endmodule
