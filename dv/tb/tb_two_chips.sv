// Two chips sharing one PPS

module tb_two_chips;
  import tb_pkg::*;

  localparam int TONES = 64;
  localparam int WATCHDOG = 100000;
  localparam int PROGRESS = 10000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_a_n = 1'b1;
  logic rst_b_n = 1'b1;
  logic pps = 1'b0;
  logic finish = 1'b0;
  int   skew;
  int   run_length;

  // Chips
  logic         active_a;
  logic         active_b;
  int           cycle_a;
  int           cycle_b;
  logic [127:0] dac_a;
  logic [127:0] dac_b;
  logic         done_a;
  logic         done_b;
  int           errors_a;
  int           errors_b;
  int           frames_a;
  int           frames_b;
  longint       load_a;
  longint       load_b;

  tb_chip #(.TONES(TONES), .CASE_ARG("case_a")) chip_a (
    .clk      (clk),
    .rst_n    (rst_a_n),
    .pps      (pps),
    .finish   (finish),
    .active   (active_a),
    .cycle    (cycle_a),
    .dac_data (dac_a),
    .apb_done (done_a),
    .errors   (errors_a),
    .frames   (frames_a),
    .load_cycle (load_a)
  );

  tb_chip #(.TONES(TONES), .CASE_ARG("case_b")) chip_b (
    .clk      (clk),
    .rst_n    (rst_b_n),
    .pps      (pps),
    .finish   (finish),
    .active   (active_b),
    .cycle    (cycle_b),
    .dac_data (dac_b),
    .apb_done (done_b),
    .errors   (errors_b),
    .frames   (frames_b),
    .load_cycle (load_b)
  );

  // Release the resets skew cycles apart
  initial begin
    skew = int'(plusarg_int("skew", 1));
    run_length = int'(plusarg_int("cycles", 0));
    if (run_length <= 0) $fatal(1, "tb_two_chips: +cycles=N is required");
    $display("tb_two_chips: chip B leaves reset %0d cycles after chip A, %0d cycles", skew, run_length);
    #1 begin
      rst_a_n = 1'b0;
      rst_b_n = 1'b0;
    end
    repeat (5) @(negedge clk);
    rst_a_n = 1'b1;
    repeat (skew) @(negedge clk);
    rst_b_n = 1'b1;
  end

  // Drive PPS on chip A's cycle numbering
  longint pps_first[$];
  longint pps_width[$];

  initial begin
    string dir;
    string line;
    string words[$];
    int fd;
    if (!$value$plusargs("case_a=%s", dir)) $fatal(1, "tb_two_chips: +case_a=DIR is required");
    fd = $fopen({dir, "/pps.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_two_chips: cannot open %s/pps.txt", dir);
    while ($fgets(line, fd) > 0) begin
      if (blank_line(line)) continue;
      split_words(line, words);
      pps_first.push_back(parse_int(words[0]));
      pps_width.push_back(parse_int(words[1]));
    end
    $fclose(fd);
    if (pps_first.size() == 0) $fatal(1, "tb_two_chips: the case has no PPS pulse");
  end

  always @(posedge clk) begin
    longint next;
    logic   level;
    next = active_a ? longint'(cycle_a) + 1 : -1;
    level = 1'b0;
    foreach (pps_first[i]) if (next >= pps_first[i] && next < pps_first[i] + pps_width[i]) level = 1'b1;
    pps <= level;
  end

  // Compare the DAC words cycle by cycle from the counter load on
  longint compared = 0;
  longint busy = 0;
  longint transient = 0;
  int     dac_faults = 0;

  always @(negedge clk) begin
    if (active_a && active_b && !finish && load_a >= 0 && cycle_a >= load_a) begin
      compared++;
      if (dac_a != 128'h0) busy++;
      if (cycle_a < load_a + 128 && dac_a != 128'h0) transient++;
      if (dac_a !== dac_b) begin
        dac_faults++;
        if (dac_faults <= 8)
          $display("ERROR tb_two_chips: chip A cycle %0d, DAC 0x%032h, chip B cycle %0d, DAC 0x%032h", cycle_a, dac_a,
                   cycle_b, dac_b);
      end
    end
  end

  // Report progress and guard the run
  always @(posedge clk) begin
    if (active_a && cycle_a > 0 && cycle_a % PROGRESS == 0)
      $display("tb_two_chips: cycle %0d, frames %0d and %0d, %0d DAC mismatches", cycle_a, frames_a, frames_b,
               dac_faults);
    if (active_a && cycle_a > run_length + WATCHDOG) $fatal(1, "tb_two_chips: watchdog");
  end

  // Compare the frames of both chips and end the run
  initial begin
    int frame_faults;
    int total;
    frame_faults = 0;
    wait (active_a && active_b && cycle_a >= run_length && cycle_b >= run_length && done_a && done_b);
    @(posedge clk);
    finish = 1'b1;
    @(posedge clk);
    if (frames_a == 0 || frames_a != frames_b) begin
      frame_faults++;
      $display("ERROR tb_two_chips: chip A sent %0d frames, chip B %0d", frames_a, frames_b);
    end
    for (longint sequence_number = 0; sequence_number < frames_a; sequence_number++) begin
      if (chip_a.frame_of(sequence_number) != chip_b.frame_of(sequence_number)) begin
        frame_faults++;
        $display("ERROR tb_two_chips: frame %0d differs between the chips", sequence_number);
      end
    end
    if (load_a < 0 || load_b != load_a - skew) begin
      dac_faults++;
      $display("ERROR tb_two_chips: the model loads chip A in cycle %0d and chip B in cycle %0d, not %0d cycles apart",
               load_a, load_b, skew);
    end
    if (busy == 0) begin
      dac_faults++;
      $display("ERROR tb_two_chips: the DAC ports stayed at zero after the load, nothing was compared");
    end
    if (transient != 0) begin
      dac_faults++;
      $display("ERROR tb_two_chips: %0d DAC words of the 128 cycles after the load are not zero", transient);
    end
    total = errors_a + errors_b + dac_faults + frame_faults;
    $display("tb_two_chips: %0d cycles compared from the load in chip A's cycle %0d, %0d with DAC output, %0d frames on each chip",
             compared, load_a, busy, frames_a);
    if (total != 0)
      $fatal(1, "tb_two_chips: %0d faults with skew %0d (chip A %0d, chip B %0d, DAC %0d, frames %0d)", total, skew,
             errors_a, errors_b, dac_faults, frame_faults);
    $display("PASS tb_two_chips skew %0d", skew);
    $finish;
  end

endmodule
