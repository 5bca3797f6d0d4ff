// Tone unit testbench

module tb_tone;
  import tbx_pkg::*;
  import tb_unit_pkg::*;

  localparam cfg_t CFG = CFG_SMALL;
  localparam int unsigned TONES = CFG.tones;
  localparam int unsigned LANES = TONES / 2;
  localparam int unsigned ANGLES = 1 << PHASE_BITS;
  localparam int unsigned CORDIC_LATENCY = 5;
  localparam int unsigned RESET_CYCLES = 5;
  localparam longint unsigned PROGRESS_CYCLES = 20000;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  localparam int unsigned STAGE_WORD_BITS = $bits(stage_wr_t) - 1 - TONE_INDEX_BITS;
  localparam int unsigned STAGE_SETTLE_CYCLES = 4;

  typedef lane_value_t [LANES-1:0] lanes_t;
  typedef logic [STAGE_WORD_BITS-1:0] stage_word_t;

  typedef struct packed {
    ref_sign_t [TONES-1:0] sign;
    sideband_t             sideband;
  } refs_t;

  logic                                             clk;
  logic                                             rst_n;
  tick_t                                            tick;
  gen_ctl_t                                         gen_ctl;
  stage_wr_t                                        stage_wr;
  tone_cfg_t                                        tone_cfg;
  logic            [           1:0]                 clips;
  lanes_t                                           lanes;
  refs_t                                            refs;

  logic            [PHASE_BITS-1:0]                 theta;
  lane_value_t                                      iq;

  logic            [     LANES-1:0][PHASE_BITS-1:0] angles;
  stage_word_t                                      staged_words[TONES];

  logic                                             stage_go;
  logic                                             stage_done;
  int unsigned                                      stage_errors;
  logic                                             time_go;
  logic                                             time_done;
  int unsigned                                      time_errors;

  string                                            vectors;
  int unsigned                                      errors;

  tbx_tone #(
      .CFG    (CFG),
      .lanes_t(lanes_t),
      .refs_t (refs_t)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .tick      (tick),
      .gen_ctl   (gen_ctl),
      .stage_wr  (stage_wr),
      .tone_cfg  (tone_cfg),
      .csum_clip (clips[1]),
      .synth_clip(clips[0]),
      .lanes     (lanes),
      .refs      (refs)
  );

  tbx_cordic #(
      .CFG  (CFG),
      .req_t(logic [PHASE_BITS-1:0]),
      .rsp_t(lane_value_t)
  ) u_cordic (
      .clk  (clk),
      .rst_n(rst_n),
      .theta(theta),
      .iq   (iq)
  );

  // Staging passes of the table, on their own reset
  tb_tone_stage #(
      .CFG(CFG)
  ) u_stage_test (
      .clk   (clk),
      .go    (stage_go),
      .done  (stage_done),
      .errors(stage_errors)
  );

  // Tracking landings of the sequencer, on its own reset
  tb_tone_time #(
      .CFG(CFG)
  ) u_time_test (
      .clk   (clk),
      .go    (time_go),
      .done  (time_done),
      .errors(time_errors)
  );

  // Probe the CORDIC input of every lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_probe
    localparam int unsigned GROUP = lane / (LANES / CHANNELS);
    localparam int unsigned SLOT = lane % (LANES / CHANNELS);
    assign angles[lane] = dut.g_group[GROUP].g_lane[SLOT].u_lane.theta_q;
    assign staged_words[2*lane] = dut.g_group[GROUP].g_lane[SLOT].u_lane.staged[0];
    assign staged_words[2*lane+1] = dut.g_group[GROUP].g_lane[SLOT].u_lane.staged[1];
  end

  // Toggle the clock
  initial begin
    clk = 1'b0;
    forever begin
      #5 clk = 1'b1;
      #5 clk = 1'b0;
    end
  end

  tb_watchdog #(
      .BENCH ("tb_tone"),
      .CYCLES(WATCHDOG_CYCLES)
  ) u_watchdog (
      .clk   (clk),
      .detail(""),
      .cycle ()
  );

  // Report a mismatch and stop after a few
  task automatic fail(string what);
    errors++;
    $error("tb_tone: %s", what);
    if (errors >= 10) $fatal(1, "tb_tone: too many mismatches");
  endtask

  // Drive idle inputs and hold reset
  task automatic reset_dut();
    rst_n = 1'b0;
    tick = '0;
    gen_ctl = '0;
    stage_wr = '0;
    tone_cfg = '{
        n_pending: WINDOW_BITS'(N_RESET),
        delay: DELAY_BITS'(DELAY_RESET),
        delay_wr: 1'b0,
        excite: EXCITE_SINE
    };
    clips = '0;
    theta = '0;
    repeat (RESET_CYCLES) @(negedge clk);
    tick.cs_first = 1'b1;
    rst_n = 1'b1;
  endtask

  // Run every angle through the CORDIC
  task automatic check_cordic();
    int fd;
    logic [31:0] expected[ANGLES];
    $display("tb_tone: CORDIC over %0d angles", ANGLES);
    fd = open_vectors("tb_tone", {vectors, "/cordic.txt"});
    for (int angle = 0; angle < ANGLES; angle++) begin
      if ($fscanf(fd, "%h", expected[angle]) != 1) $fatal(1, "tb_tone: cordic.txt too short");
    end
    $fclose(fd);
    for (int cycle = 0; cycle < ANGLES + CORDIC_LATENCY; cycle++) begin
      @(negedge clk);
      if (cycle >= CORDIC_LATENCY) begin
        int angle = cycle - CORDIC_LATENCY;
        if (iq !== expected[angle][2*LANE_VALUE_BITS-1:0]) begin
          fail($sformatf("CORDIC angle %0d gave %h, expected %h", angle, iq, expected[angle]));
        end
      end
      theta         = PHASE_BITS'(cycle);
      tick.cs_first = !tick.cs_first;
    end
    $display("tb_tone: CORDIC done, %0d mismatches", errors);
  endtask

  // Play cycles.txt and compare every cycle
  task automatic play_cycles();
    int fd;
    int fields;
    longint unsigned cycle;
    logic [7:0] ctl_word;
    logic [63:0] stage_word;
    logic [31:0] config_word;
    logic [3:0] clip_word;
    lanes_t lanes_expected;
    refs_t refs_expected;
    refs_t refs_mask;
    logic [3:0] angle_known;
    logic [LANES-1:0][PHASE_BITS-1:0] angles_expected;

    fd = open_vectors("tb_tone", {vectors, "/cycles.txt"});
    reset_dut();
    cycle = 0;
    forever begin
      fields = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h\n",
          ctl_word,
          stage_word,
          config_word,
          clip_word,
          lanes_expected,
          refs_expected,
          refs_mask,
          angle_known,
          angles_expected
      );
      if (fields != 9) break;

      // Compare the outputs of this cycle
      if (lanes !== lanes_expected) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (lanes[lane] !== lanes_expected[lane]) begin
            fail($sformatf(
                 "cycle %0d lane %0d: %h, expected %h",
                 cycle,
                 lane,
                 lanes[lane],
                 lanes_expected[lane]
                 ));
            break;
          end
        end
      end
      if (angle_known[0] && angles !== angles_expected) begin
        fail($sformatf("cycle %0d angles %h, expected %h", cycle, angles, angles_expected));
      end
      if (((refs ^ refs_expected) & refs_mask) !== '0) begin
        fail($sformatf(
             "cycle %0d refs %h, expected %h under mask %h", cycle, refs, refs_expected, refs_mask
             ));
      end

      // Drive the inputs of this cycle
      tick.count    = TIME_BITS'(4 * cycle);
      tick.cs_first = !cycle[0];
      tick.parity   = cycle[1];
      gen_ctl       = gen_ctl_t'(ctl_word[$bits(gen_ctl_t)-1:0]);
      stage_wr      = stage_wr_t'(stage_word[$bits(stage_wr_t)-1:0]);
      tone_cfg      = tone_cfg_t'(config_word[$bits(tone_cfg_t)-1:0]);
      clips         = clip_word[1:0];

      if (cycle % PROGRESS_CYCLES == 0) begin
        $display("tb_tone: cycle %0d, channel sample %0d, %0d mismatches", cycle, cycle / 2,
                 errors);
      end
      cycle++;
      @(negedge clk);
    end
    $fclose(fd);
    if (cycle == 0) $fatal(1, "tb_tone: cycles.txt is empty");
    $display("tb_tone: played %0d cycles", cycle);
  endtask

  // Step the time base by one cycle with idle control
  task automatic idle_cycle(inout longint unsigned cycle);
    tick.count    = TIME_BITS'(4 * cycle);
    tick.cs_first = !cycle[0];
    tick.parity   = cycle[1];
    cycle++;
    @(negedge clk);
  endtask

  // Compare the staged word of every tone with the words written so far
  task automatic compare_staged(stage_word_t expected[TONES], string when);
    for (int tone = 0; tone < TONES; tone++) begin
      if (staged_words[tone] !== expected[tone]) begin
        fail($sformatf("%s: tone %0d staged %h, expected %h", when, tone, staged_words[tone],
                       expected[tone]));
      end
    end
  endtask

  // Drive one staging write of a new word for a tone
  task automatic drive_stage_write(input int unsigned tone, ref stage_word_t expected[TONES]);
    stage_word_t word;

    word = stage_word_t'({$urandom, $urandom});
    if (word == expected[tone]) word = ~word;
    stage_wr = stage_wr_t'({1'b1, TONE_INDEX_BITS'(tone), word});
    expected[tone] = word;
  endtask

  // Write every tone once, alone and then back to back, and check that no other tone changes
  task automatic check_stage_isolation();
    stage_word_t expected[TONES];
    int unsigned order[TONES];
    longint unsigned cycle;

    $display("tb_tone: staging isolation over %0d tones", TONES);
    reset_dut();
    cycle = 0;
    for (int tone = 0; tone < TONES; tone++) begin
      expected[tone] = '0;
      order[tone]    = tone;
    end
    order.shuffle();
    compare_staged(expected, "after reset");

    // Write single tones in shuffled order
    foreach (order[index]) begin
      drive_stage_write(order[index], expected);
      idle_cycle(cycle);
      stage_wr = '0;
      repeat (STAGE_SETTLE_CYCLES) idle_cycle(cycle);
      compare_staged(expected, $sformatf("single write of tone %0d", order[index]));
    end

    // Write every tone on consecutive cycles
    order.shuffle();
    foreach (order[index]) begin
      drive_stage_write(order[index], expected);
      idle_cycle(cycle);
    end
    stage_wr = '0;
    repeat (STAGE_SETTLE_CYCLES) idle_cycle(cycle);
    compare_staged(expected, "burst of writes");
    $display("tb_tone: staging isolation done, %0d mismatches", errors);
  endtask

  initial begin
    errors = 0;
    stage_go = 1'b0;
    time_go = 1'b0;
    vectors = vector_folder("tb_tone");
    reset_dut();
    check_cordic();
    play_cycles();
    check_stage_isolation();
    stage_go = 1'b1;
    wait (stage_done);
    errors += stage_errors;
    time_go = 1'b1;
    wait (time_done);
    errors += time_errors;
    if (errors != 0) $fatal(1, "tb_tone: %0d mismatches", errors);
    $display("PASS tb_tone");
    $finish;
  end

endmodule
