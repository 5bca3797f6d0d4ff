// APB bus-functional model

module tb_apb #(
  parameter int TONES = 64
) (
  input  logic        clk,
  input  logic        active,
  input  int          cycle,
  input  int          next_cycle,
  input  int          run_length,
  input  logic        final_segment,
  output logic        psel,
  output logic        penable,
  output logic        pwrite,
  output logic [15:0] paddr,
  output logic [31:0] pwdata,
  output logic [3:0]  pstrb,
  output logic [2:0]  pprot,
  input  logic [31:0] prdata,
  input  logic        pready,
  input  logic        pslverr,
  output logic        done,
  output logic        drops_valid,
  output logic [31:0] drops_value,
  output logic        capture_drops_valid,
  output logic [31:0] capture_drops_value,
  output int          errors,
  output int          transfers
);
  import tb_pkg::*;

  localparam int WAIT_LIMIT = 20000;
  localparam int CAPTURE_REGION_WAIT = TONES / 2 + 32;
  localparam logic [15:0] CAPTURE_MODE = 16'h0280;
  localparam logic [15:0] CAPTURE_DROPS = 16'h02BC;

  typedef struct {
    int          when;
    bit          write;
    logic [15:0] address;
    logic [31:0] data;
    bit          error;
    logic [31:0] mask;
    logic [3:0]  strobe;
    bit          capture_drops;
    bit          capture_event_drops;
    bit          keep;
    bit          same_as_kept;
    string       label;
  } transfer_t;

  typedef enum logic [1:0] {IDLE, SETUP, ACCESS} phase_t;

  transfer_t schedule[$];
  transfer_t final_reads[$];
  transfer_t current;
  phase_t    phase;
  int        position;
  int        final_position;
  int        wait_cycles;
  logic [31:0] kept;
  bit          capture_used = 1'b0;

  // Load the schedule and the closing reads
  initial begin
    automatic string dir = case_dir();
    string line;
    string words[$];
    int fd;
    int line_number;

    line_number = 0;
    fd = $fopen({dir, "/apb.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_apb: cannot open %s/apb.txt", dir);
    while ($fgets(line, fd) > 0) begin
      transfer_t entry;
      line_number++;
      if (blank_line(line)) continue;
      split_words(line, words);
      if (words.size() < 6) $fatal(1, "tb_apb: apb.txt line %0d has %0d fields", line_number, words.size());
      entry.when = int'(parse_int(words[0]));
      entry.write = (words[1] == "W" || words[1] == "w");
      if (!entry.write && words[1] != "R" && words[1] != "r")
        $fatal(1, "tb_apb: apb.txt line %0d: kind %s", line_number, words[1]);
      entry.address = 16'(parse_hex(words[2]));
      entry.data = 32'(parse_hex(words[3]));
      entry.error = parse_int(words[4]) != 0;
      entry.mask = 32'(parse_hex(words[5]));
      entry.strobe = (words.size() > 6) ? 4'(parse_hex(words[6])) : 4'hF;
      entry.capture_drops = 0;
      entry.capture_event_drops = 0;
      entry.keep = 0;
      entry.same_as_kept = 0;
      entry.label = $sformatf("apb.txt:%0d", line_number);
      if (entry.write && entry.address == CAPTURE_MODE) capture_used = 1;
      if (schedule.size() > 0 && entry.when <= schedule[$].when)
        $fatal(1, "tb_apb: apb.txt line %0d: cycle %0d not after the previous one", line_number, entry.when);
      schedule.push_back(entry);
    end
    $fclose(fd);

    // Read back each counter listed in counters.txt
    // The case generator already appends these reads to apb.txt, so they are
    // repeated here only on request.
    fd = $test$plusargs("read_counters") ? $fopen({dir, "/counters.txt"}, "r") : 0;
    if (fd != 0) begin
      line_number = 0;
      while ($fgets(line, fd) > 0) begin
        transfer_t entry;
        int address;
        line_number++;
        if (blank_line(line)) continue;
        split_words(line, words);
        address = register_address(words[0]);
        if (address < 0 || words.size() < 2)
          $fatal(1, "tb_apb: counters.txt line %0d: %s", line_number, line);
        entry.when = -1;
        entry.write = 0;
        entry.address = 16'(address);
        entry.data = 32'(parse_int(words[1]));
        entry.error = 0;
        entry.mask = 32'hFFFF_FFFF;
        entry.strobe = 4'h0;
        entry.capture_drops = 0;
        entry.capture_event_drops = 0;
        entry.keep = 0;
        entry.same_as_kept = 0;
        entry.label = $sformatf("counters.txt:%0d %s", line_number, words[0]);
        final_reads.push_back(entry);
      end
      $fclose(fd);
    end

    // Write with a partial strobe, then read DROPS and CONFIG
    // The case format has no strobe field, so the rejected partial write is
    // checked here. HEADROOM must keep its value and ERROR must show ADDRESS.
    // A case that writes CAPTURE_MODE also reads CAPTURE_DROPS for the check
    // of the event frames' sequence.
    begin
      transfer_t entry;
      entry.when = -1;
      entry.error = 0;
      entry.capture_drops = 0;
      entry.capture_event_drops = 0;
      entry.keep = 0;
      entry.same_as_kept = 0;

      entry.write = 0;
      entry.address = 16'h002C;
      entry.data = 0;
      entry.mask = 0;
      entry.strobe = 4'h0;
      entry.keep = 1;
      entry.label = "closing read of HEADROOM";
      final_reads.push_back(entry);

      entry.write = 1;
      entry.data = 32'h7;
      entry.strobe = 4'h7;
      entry.error = 1;
      entry.keep = 0;
      entry.label = "closing write of HEADROOM with pstrb 0x7";
      final_reads.push_back(entry);

      entry.write = 0;
      entry.data = 0;
      entry.strobe = 4'h0;
      entry.error = 0;
      entry.same_as_kept = 1;
      entry.label = "closing read of HEADROOM after the rejected write";
      final_reads.push_back(entry);

      entry.address = 16'h0010;
      entry.data = 32'h40;
      entry.mask = 32'h40;
      entry.same_as_kept = 0;
      entry.label = "closing read of ERROR";
      final_reads.push_back(entry);

      entry.address = 16'h008C;
      entry.data = 0;
      entry.mask = 0;
      entry.capture_drops = 1;
      entry.label = "closing read of DROPS";
      final_reads.push_back(entry);

      if (capture_used) begin
        entry.address = CAPTURE_DROPS;
        entry.capture_drops = 0;
        entry.capture_event_drops = 1;
        entry.label = "closing read of CAPTURE_DROPS";
        final_reads.push_back(entry);
        entry.capture_event_drops = 0;
      end

      entry.address = 16'h0004;
      entry.data = 32'h0810_0000 | 32'(TONES);
      entry.mask = 32'hFFFF_FFFF;
      entry.capture_drops = 0;
      entry.label = "closing read of CONFIG";
      final_reads.push_back(entry);
    end
    $display("tb_apb: %0d transfers scheduled, %0d closing reads", schedule.size(), final_reads.size());
  end

  // Tell whether a transfer is due in the next cycle
  function automatic bit due(int schedule_position, int final_read_position, output transfer_t entry);
    if (schedule_position < schedule.size()) begin
      entry = schedule[schedule_position];
      if (entry.when < next_cycle)
        $fatal(1, "tb_apb: schedule overrun, %s due in cycle %0d cannot start before cycle %0d",
               entry.label, entry.when, next_cycle);
      return entry.when == next_cycle;
    end
    if (final_segment && next_cycle >= run_length && final_read_position < final_reads.size()) begin
      entry = final_reads[final_read_position];
      return 1;
    end
    return 0;
  endfunction

  // Drive the setup phase
  task automatic start(transfer_t entry);
    current <= entry;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= entry.write;
    paddr <= entry.address;
    pwdata <= entry.write ? entry.data : 32'h0;
    pstrb <= entry.write ? entry.strobe : 4'h0;
    pprot <= 3'($urandom);
    phase <= SETUP;
  endtask

  // Check a completed transfer
  task automatic finish(transfer_t entry);
    transfers++;
    if (pslverr !== entry.error) begin
      errors++;
      $display("ERROR tb_apb: %s %s 0x%04h in cycle %0d: pslverr %b, expected %b",
               entry.label, entry.write ? "write" : "read", entry.address, cycle, pslverr, entry.error);
    end
    if (!entry.write && ((prdata ^ entry.data) & entry.mask) !== 32'h0) begin
      errors++;
      $display("ERROR tb_apb: %s read 0x%04h in cycle %0d: data 0x%08h, expected 0x%08h under mask 0x%08h",
               entry.label, entry.address, cycle, prdata, entry.data, entry.mask);
    end
    if (entry.address >= 16'h4000 && entry.address < 16'h8000 && wait_cycles > CAPTURE_REGION_WAIT) begin
      errors++;
      $display("ERROR tb_apb: %s %s 0x%04h in cycle %0d waited %0d cycles, the capture region waits at most %0d",
               entry.label, entry.write ? "write" : "read", entry.address, cycle, wait_cycles, CAPTURE_REGION_WAIT);
    end
    if (entry.keep) kept <= prdata;
    if (entry.same_as_kept && prdata !== kept) begin
      errors++;
      $display("ERROR tb_apb: %s in cycle %0d: data 0x%08h, before the write 0x%08h",
               entry.label, cycle, prdata, kept);
    end
    if (entry.capture_drops) begin
      drops_value <= prdata;
      drops_valid <= 1'b1;
    end
    if (entry.capture_event_drops) begin
      capture_drops_value <= prdata;
      capture_drops_valid <= 1'b1;
    end
  endtask

  // Step the bus once a cycle
  always @(posedge clk) begin
    transfer_t entry;
    int schedule_position;
    int final_read_position;
    if (next_cycle < 0) begin
      psel <= 1'b0;
      penable <= 1'b0;
      pwrite <= 1'b0;
      pstrb <= 4'h0;
      phase <= IDLE;
      position <= 0;
      final_position <= 0;
      done <= 1'b0;
      drops_valid <= 1'b0;
      capture_drops_valid <= 1'b0;
      wait_cycles <= 0;
    end else begin
      schedule_position = position;
      final_read_position = final_position;
      case (phase)
        IDLE: begin
          if (due(schedule_position, final_read_position, entry)) start(entry);
        end
        SETUP: begin
          penable <= 1'b1;
          phase <= ACCESS;
          wait_cycles <= 0;
        end
        ACCESS: begin
          if (pready === 1'b1) begin
            finish(current);
            psel <= 1'b0;
            penable <= 1'b0;
            phase <= IDLE;
            if (current.when >= 0) schedule_position++;
            else final_read_position++;
            position <= schedule_position;
            final_position <= final_read_position;

            // Start the next transfer back to back
            if (due(schedule_position, final_read_position, entry)) start(entry);
          end else begin
            wait_cycles <= wait_cycles + 1;
            if (wait_cycles > WAIT_LIMIT)
              $fatal(1, "tb_apb: %s waited %0d cycles for pready", current.label, wait_cycles);
          end
        end
        default: phase <= IDLE;
      endcase

      done <= final_segment && schedule_position >= schedule.size()
              && final_read_position >= final_reads.size() && phase == IDLE;
    end
  end

  initial begin
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
    pprot = 0;
    errors = 0;
    transfers = 0;
    done = 0;
    drops_valid = 0;
    drops_value = 0;
    capture_drops_valid = 0;
    capture_drops_value = 0;
    phase = IDLE;
  end

endmodule
