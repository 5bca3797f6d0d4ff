// Crest meter unit testbench

module tb_crest;
  import tbx_pkg::*;
  import tb_unit_pkg::*;

  localparam cfg_t CFG = CFG_BUILD;
  localparam int unsigned RESET_CYCLES = 5;
  localparam int unsigned SETTLE_COUNT = SAMPLES_PER_CYCLE * 2 * SETTLE_SAMPLES;
  localparam longint unsigned PROGRESS_CYCLES = 20000;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned MAX_ERRORS = 10;

  typedef struct {
    longint unsigned             cycle;
    logic [31:0]                 time_lo;
    logic [CREST_PEAK_BITS-1:0]  peak;
    logic [CREST_POWER_BITS-1:0] power;
    logic [CREST_COUNT_BITS-1:0] dac_sats;
    logic [CREST_COUNT_BITS-1:0] csum_sats;
  } expected_t;

  logic                 clk;
  logic                 rst_n;
  tick_t                tick;
  gen_ctl_t             gen_ctl;
  logic                 csum_clip;
  crest_tap_t           tap;
  crest_report_t        report;

  string                vectors;
  string                detail;
  int unsigned          errors;
  expected_t            expected[$];
  expected_t            last;
  bit                   holding;
  longint unsigned      cycle;
  logic [TIME_BITS-1:0] count;
  logic [TIME_BITS-1:0] count_base;
  int unsigned          reports_seen;

  tbx_crest #(
      .CFG(CFG)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .tick     (tick),
      .gen_ctl  (gen_ctl),
      .csum_clip(csum_clip),
      .tap      (tap),
      .report   (report)
  );

  // Toggle the clock
  initial begin
    clk = 1'b0;
    forever begin
      #5 clk = 1'b1;
      #5 clk = 1'b0;
    end
  end

  tb_watchdog #(
      .BENCH ("tb_crest"),
      .CYCLES(WATCHDOG_CYCLES)
  ) u_watchdog (
      .clk   (clk),
      .detail(detail),
      .cycle ()
  );

  // Report a mismatch and stop after a few
  task automatic fail(string what);
    errors++;
    $error("tb_crest: cycle %0d: %s", cycle, what);
    if (errors >= MAX_ERRORS) $fatal(1, "tb_crest: too many mismatches");
  endtask

  // Read the expected reports
  task automatic read_reports();
    int fd;
    string line;
    string keyword;
    int line_number;
    expected_t entry;

    fd = open_vectors("tb_crest", {vectors, "/reports.txt"});
    line_number = 0;
    while (next_command(fd, line, keyword, line_number)) begin
      if ($sscanf(
              line,
              "%d %h %h %h %h %h",
              entry.cycle,
              entry.time_lo,
              entry.peak,
              entry.power,
              entry.dac_sats,
              entry.csum_sats
          ) != 6) begin
        $fatal(1, "tb_crest: reports.txt line %0d unreadable: %s", line_number, line);
      end
      expected.push_back(entry);
    end
    $fclose(fd);
    if (expected.size() == 0) $fatal(1, "tb_crest: reports.txt is empty");
    $display("tb_crest: %0d reports expected", expected.size());
  endtask

  // Compare the report port of this cycle with the next expected report
  task automatic check_report();
    bit due;
    due = expected.size() > 0 && expected[0].cycle == cycle;
    if (report.report !== due) begin
      if (due) fail($sformatf("no report, expected the one of window time %h", expected[0].time_lo));
      else fail($sformatf("unexpected report of window time %h", report.time_lo));
    end
    if (due) begin
      last = expected.pop_front();
      holding = 1'b1;
    end
    if (holding && {report.time_lo, report.peak, report.power, report.dac_sats, report.csum_sats} !==
        {last.time_lo, last.peak, last.power, last.dac_sats, last.csum_sats}) begin
      fail($sformatf(
           "report time %h peak %h power %h DAC sats %h csum sats %h, expected %h %h %h %h %h",
           report.time_lo,
           report.peak,
           report.power,
           report.dac_sats,
           report.csum_sats,
           last.time_lo,
           last.peak,
           last.power,
           last.dac_sats,
           last.csum_sats
           ));
    end
    if (due && report.report === 1'b1) begin
      reports_seen++;
      $display("tb_crest: cycle %0d report %0d, window time %h, peak %0d, power %0d", cycle,
               reports_seen, report.time_lo, report.peak, report.power);
    end
  endtask

  // Drive the time base of one cycle from the running counter
  task automatic drive_tick(input bit load);
    tick.count    = count;
    tick.cs_first = count[2:0] == 3'd0;
    tick.parity   = count[3];
    tick.load     = load;
    tick.settled  = (count - count_base) >= TIME_BITS'(SETTLE_COUNT);
  endtask

  // Hold reset for some cycles with idle inputs
  task automatic hold_reset(input int unsigned cycles);
    rst_n = 1'b0;
    tick = '0;
    gen_ctl = '0;
    csum_clip = 1'b0;
    tap = '0;
    holding = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      if (report.report !== 1'b0) fail("report in reset");
      cycle++;
    end
    rst_n = 1'b1;
    count = '0;
    count_base = '0;
  endtask

  // Play stimulus.txt and compare every cycle
  task automatic play();
    int fd;
    string line;
    string keyword;
    int line_number;
    int unsigned repeat_count;
    logic [7:0] ctl_word;
    logic clip_bit;
    logic [$bits(crest_tap_t)-1:0] tap_word;
    logic [TIME_BITS-1:0] load_count;
    bit load_next;

    fd = open_vectors("tb_crest", {vectors, "/stimulus.txt"});
    line_number = 0;
    load_next = 1'b0;
    load_count = '0;
    while (next_command(fd, line, keyword, line_number)) begin
      case (keyword)
        "S": begin
          if ($sscanf(line, "S %d %h %h %h", repeat_count, ctl_word, clip_bit, tap_word) != 4) begin
            $fatal(1, "tb_crest: stimulus.txt line %0d unreadable", line_number);
          end
          repeat (repeat_count) begin
            check_report();

            // Drive this cycle's inputs
            if (load_next) begin
              count = load_count;
              count_base = load_count;
            end
            drive_tick(load_next);
            load_next = 1'b0;
            gen_ctl = gen_ctl_t'(ctl_word[$bits(gen_ctl_t)-1:0]);
            csum_clip = clip_bit;
            tap = crest_tap_t'(tap_word);
            if (cycle % PROGRESS_CYCLES == 0) begin
              $display("tb_crest: cycle %0d, counter %h, %0d reports, %0d mismatches", cycle,
                       count, reports_seen, errors);
            end
            detail = $sformatf(", stimulus line %0d", line_number);
            @(negedge clk);
            cycle++;
            count += TIME_BITS'(SAMPLES_PER_CYCLE);
          end
        end
        "L": begin
          if ($sscanf(line, "L %h", load_count) != 1) begin
            $fatal(1, "tb_crest: stimulus.txt line %0d unreadable", line_number);
          end
          load_next = 1'b1;
          $display("tb_crest: cycle %0d, counter load to %h", cycle, load_count);
        end
        "R": begin
          if ($sscanf(line, "R %d", repeat_count) != 1) begin
            $fatal(1, "tb_crest: stimulus.txt line %0d unreadable", line_number);
          end
          $display("tb_crest: cycle %0d, reset for %0d cycles", cycle, repeat_count);
          check_report();
          hold_reset(repeat_count);
        end
        default: $fatal(1, "tb_crest: stimulus.txt line %0d has no command: %s", line_number, line);
      endcase
    end
    $fclose(fd);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    reports_seen = 0;
    holding = 1'b0;
    detail = "";
    vectors = vector_folder("tb_crest");
    read_reports();

    // Power-up reset, not counted on the vectors' cycle scale
    rst_n = 1'b0;
    tick = '0;
    gen_ctl = '0;
    csum_clip = 1'b0;
    tap = '0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    count = '0;
    count_base = '0;

    play();
    if (expected.size() != 0) begin
      fail($sformatf("%0d reports never came, the next due in cycle %0d", expected.size(),
                     expected[0].cycle));
    end
    $display("tb_crest: %0d cycles, %0d reports, %0d mismatches", cycle, reports_seen, errors);
    if (errors != 0) $fatal(1, "tb_crest: %0d mismatches", errors);
    $display("PASS tb_crest");
    $finish;
  end

endmodule
