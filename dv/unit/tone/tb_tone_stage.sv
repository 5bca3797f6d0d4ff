// Staging pass testbench

module tb_tone_stage
  import tbx_pkg::*;
#(
    parameter cfg_t CFG = CFG_SMALL
) (
    input  logic        clk,
    input  logic        go,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned TONES = CFG.tones;
  localparam int unsigned TONE_BITS = $clog2(TONES);
  localparam int unsigned ENTRY_BITS = 2 * PHASE_BITS + AMP_BITS + 1;
  localparam longint PASS_TAIL = STAGE_PIPE;
  localparam int unsigned PASS_ROUNDS = 24;
  localparam longint SWEEP_LATE = 7;

  typedef struct packed {
    logic                                complete;
    logic                                host_en;
    logic                                host_we;
    logic                                table_bank;
    logic [TONE_BITS-1:0]                table_tone;
    logic [ENTRY_BITS-1:0]               host_entry;
    logic                                active_bank;
    logic                                pending_swap;
    logic                                stage_bank;
    logic                                stage_start;
    logic                                stage_cancel;
    logic                                landed;
    logic [WINDOW_BITS-1:0]              n;
    logic [WINDOW_BITS-1:0]              offset;
    logic                                stage_track;
    logic signed [TRACK_OFFSET_BITS-1:0] pass_offset;
    plan_t                               plan;
  } table_req_t;

  typedef struct packed {
    logic                       clear_busy;
    logic [1:0]                 bank_busy;
    logic                       read_idle;
    logic                       read_done;
    logic [ENTRY_BITS-1:0]      read_entry;
    logic                       stage_busy;
    logic                       stage_ready;
    stage_wr_t                  stage_wr;
    logic                       pass_read;
    logic [TONE_INDEX_BITS-1:0] pass_tone;
  } table_rsp_t;

  typedef struct {
    int unsigned w;
    int unsigned offset;
    int unsigned amp;
    bit          enable;
  } entry_t;

  typedef struct {
    longint    cycle;
    stage_wr_t data;
  } write_t;

  logic       rst_n;
  table_req_t req;
  table_rsp_t rsp;

  entry_t     entries     [TONES];
  int         decided     [TONES];
  longint     cyc;
  longint     read_cycle  [$];
  int         read_tone   [$];
  longint     ready_rise  [$];
  write_t     writes      [$];
  logic       ready_before;
  logic [WINDOW_BITS-1:0] next_n;
  logic [WINDOW_BITS-1:0] next_offset;
  logic [WINDOW_BITS-1:0] late_offset;
  longint late_cycle;
  plan_t                  pass_plan;
  int unsigned            dither      [TONES];

  tbx_table #(
      .CFG  (CFG),
      .req_t(table_req_t),
      .rsp_t(table_rsp_t)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req),
      .rsp  (rsp)
  );

  // Report a mismatch and stop after a few
  task automatic fail(string what);
    errors++;
    $error("tb_tone_stage: cycle %0d: %s", cyc, what);
    if (errors >= 10) $fatal(1, "tb_tone_stage: too many mismatches");
  endtask

  task automatic check_value(string what, longint got, longint expected);
    if (got != expected) fail($sformatf("%s: %0d, expected %0d", what, got, expected));
  endtask

  // Step one cycle, record the outputs and answer for the loop
  // The loop answers a tracking read two cycles after it and drives unknown otherwise, so an
  // answer taken in any other cycle spoils the word it reaches.
  task automatic next();
    @(negedge clk);
    cyc++;
    req.stage_start  = 1'b0;
    req.stage_cancel = 1'b0;
    req.landed       = 1'b0;
    req.host_en      = 1'b0;
    req.host_we      = 1'b0;
    req.pass_offset  = 'x;
    req.plan         = plan_t'({$urandom, $urandom});
    req.n            = next_n;
    req.offset       = (cyc == late_cycle) ? late_offset : next_offset;
    next_offset      = req.offset;
    if (read_cycle.size() != 0 && read_cycle[0] == cyc - 2) begin
      req.pass_offset = TRACK_OFFSET_BITS'(decided[read_tone[0]]);
      void'(read_cycle.pop_front());
      void'(read_tone.pop_front());
    end
    if (rsp.pass_read) begin
      read_cycle.push_back(cyc);
      read_tone.push_back(int'(rsp.pass_tone));
    end
    if (rsp.stage_wr.valid) writes.push_back('{cycle: cyc, data: rsp.stage_wr});
    if (rsp.stage_ready && !ready_before) ready_rise.push_back(cyc);
    ready_before = rsp.stage_ready;
  endtask

  task automatic wait_cycles(longint count);
    repeat (count) next();
  endtask

  // Expected word after the offset, reduced modulo N
  function automatic longint reduced(int unsigned w, int offset, int unsigned n);
    longint value;
    value = (longint'(w) + longint'(offset)) % longint'(n);
    if (value < 0) value += n;
    return value;
  endfunction

  // Write every entry of bank 0 while bank 1 is active
  task automatic write_table();
    req.active_bank = 1'b1;
    for (int tone = 0; tone < TONES; tone++) begin
      entry_t entry;
      entry.w      = $urandom_range(0, 65535);
      entry.offset = $urandom_range(0, 65535);
      entry.amp    = $urandom_range(0, 7);
      entry.enable = 1'($urandom_range(0, 1));
      if (tone < 4) entry.w = (tone < 2) ? tone : 65535 - tone;
      entries[tone] = entry;
      while (rsp.bank_busy[0]) next();
      req.host_en    = 1'b1;
      req.host_we    = 1'b1;
      req.complete   = 1'b1;
      req.table_bank = 1'b0;
      req.table_tone = TONE_BITS'(tone);
      req.host_entry = {1'(entry.enable), AMP_BITS'(entry.amp), PHASE_BITS'(entry.offset),
                        PHASE_BITS'(entry.w)};
      next();
      req.complete = 1'b0;
    end
    req.active_bank = 1'b0;
  endtask

  // Choose the decided offsets, edge values first
  task automatic choose_offsets();
    static int edges[6] = '{-1024, -1023, -1, 0, 1, 1023};
    for (int tone = 0; tone < TONES; tone++) begin
      if (tone >= 4 && tone < 10) decided[tone] = edges[tone-4];
      else decided[tone] = $urandom_range(0, 2047) - 1024;
    end
  endtask

  // Draw the plan of the next pass, a quarter of them with the smallest seeds, and its dither
  task automatic choose_plan();
    logic [31:0] x;
    pass_plan.enable = $urandom_range(0, 2) != 0;
    pass_plan.seed = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 3) : $urandom;
    if (pass_plan.seed == 0) pass_plan.seed = 1;
    x = pass_plan.seed;
    for (int tone = 0; tone < TONES; tone++) begin
      x ^= x << 13;
      x ^= x >> 17;
      x ^= x << 5;
      dither[tone] = pass_plan.enable ? int'(x[31:16]) : 0;
    end
  endtask

  // Start a pass in the current cycle and return the cycle of its first read
  function automatic longint first_read(longint start_cycle);
    return (start_cycle + 1 > TONES) ? start_cycle + 1 : TONES;
  endfunction

  // N follows in the next cycle, as it does from the register file's flops, and a sweep offset
  // comes SWEEP_LATE cycles after the start, when the sweep has reduced its first step
  task automatic start_pass(bit track, int unsigned n, int unsigned offset);
    choose_plan();
    req.stage_start = 1'b1;
    req.plan        = pass_plan;
    req.stage_track = track;
    req.stage_bank  = 1'b0;
    next_n          = WINDOW_BITS'(n);
    next_offset     = '0;
    late_offset     = WINDOW_BITS'(offset);
    late_cycle      = cyc + SWEEP_LATE;
  endtask

  // Check the words of one pass
  task automatic check_words(string step, write_t words[$], bit track, int unsigned n,
                             int unsigned offset, longint ready_cycle);
    check_value($sformatf("%s: staging writes", step), words.size(), TONES);
    foreach (words[index]) begin
      longint word;
      stage_wr_t data;
      entry_t entry;
      data  = words[index].data;
      entry = entries[index];
      word  = reduced(entry.w, track ? decided[index] : int'(offset), n);
      check_value($sformatf("%s: tone order", step), data.tone, index);
      check_value($sformatf("%s: wq of tone %0d (w %0d, a %0d, N %0d)", step, index, entry.w,
                            decided[index], n), data.wq, (word << PHASE_BITS) / n);
      check_value($sformatf("%s: wr of tone %0d (w %0d, a %0d, N %0d)", step, index, entry.w,
                            decided[index], n), data.wr, (word << PHASE_BITS) % n);
      check_value($sformatf("%s: offset of tone %0d (plan %0d, seed %h)", step, index,
                            pass_plan.enable, pass_plan.seed), data.offset,
                  (entry.offset + dither[index]) % (1 << PHASE_BITS));
      check_value($sformatf("%s: amplitude of tone %0d", step, index), data.amp, entry.amp);
      check_value($sformatf("%s: enable of tone %0d", step, index), data.enable, entry.enable);
      if (words[index].cycle >= ready_cycle) fail($sformatf("%s: write after completion", step));
    end
  endtask

  // Check the loop requests of one pass
  task automatic check_reads(string step, longint reads[$], int tones[$], bit track,
                             longint first);
    check_value($sformatf("%s: tracking reads", step), reads.size(), track ? TONES : 0);
    foreach (reads[index]) begin
      check_value($sformatf("%s: cycle of tracking read %0d", step, index), reads[index],
                  first + index);
      check_value($sformatf("%s: tone of tracking read %0d", step, index), tones[index], index);
    end
  endtask

  // Run one whole pass and check it
  task automatic run_pass(string step, bit track, int unsigned n, int unsigned offset);
    longint start_cycle;
    longint first;
    longint ready_cycle;
    longint reads[$];
    int tones[$];

    writes.delete();
    ready_rise.delete();
    start_pass(track, n, offset);
    start_cycle = cyc;
    first = first_read(start_cycle);
    ready_cycle = first + TONES + PASS_TAIL;
    while (cyc < ready_cycle + 2) begin
      next();
      if (rsp.pass_read) begin
        reads.push_back(cyc);
        tones.push_back(int'(rsp.pass_tone));
      end
    end
    check_value($sformatf("%s: rises of ready", step), ready_rise.size(), 1);
    if (ready_rise.size() != 0) begin
      check_value($sformatf("%s: completion cycle", step), ready_rise[0], ready_cycle);
    end
    check_reads(step, reads, tones, track, first);
    check_words(step, writes, track, n, offset, ready_cycle);

    // Land the change so the next pass may start
    req.landed = 1'b1;
    next();
    if (rsp.stage_ready) fail($sformatf("%s: ready held after the landing", step));
  endtask

  // Cancel a tracking pass by the start of a commit's pass
  task automatic commit_over_tracking(string step, int unsigned n_track, int unsigned n_commit,
                                      longint cancel_after, bit with_cancel);
    longint commit_cycle;
    longint first;
    longint ready_cycle;
    write_t tracked[$];
    write_t staged[$];

    writes.delete();
    ready_rise.delete();
    start_pass(1'b1, n_track, 0);
    wait_cycles(cancel_after);
    start_pass(1'b0, n_commit, 0);
    req.stage_cancel = with_cancel;
    commit_cycle = cyc;
    first = first_read(commit_cycle);
    ready_cycle = first + TONES + PASS_TAIL;
    while (cyc < ready_cycle + 2) begin
      next();
      if (rsp.pass_read) fail($sformatf("%s: tracking read after the commit", step));
    end

    // Words up to the commit belong to the tracking pass, every later one to the commit
    foreach (writes[index]) begin
      if (writes[index].cycle <= commit_cycle) tracked.push_back(writes[index]);
      else staged.push_back(writes[index]);
    end
    foreach (tracked[index]) begin
      longint word;
      word = reduced(entries[index].w, decided[index], n_track);
      check_value($sformatf("%s: tracking word of tone %0d", step, index), tracked[index].data.tone,
                  index);
      check_value($sformatf("%s: tracking wq of tone %0d", step, index), tracked[index].data.wq,
                  (word << PHASE_BITS) / n_track);
    end
    check_value($sformatf("%s: rises of ready", step), ready_rise.size(), 1);
    if (ready_rise.size() != 0) begin
      check_value($sformatf("%s: completion cycle", step), ready_rise[0], ready_cycle);
    end
    check_words(step, staged, 1'b0, n_commit, 0, ready_cycle);
    req.landed = 1'b1;
    next();
  endtask

  // Cancel a pass with no start, as a sweep stop does
  task automatic cancel_alone(string step, int unsigned n, longint cancel_after);
    longint cancel_cycle;
    writes.delete();
    ready_rise.delete();
    start_pass(1'b1, n, 0);
    wait_cycles(cancel_after);
    req.stage_cancel = 1'b1;
    cancel_cycle = cyc;
    wait_cycles(TONES + PASS_TAIL + 8);
    check_value($sformatf("%s: rises of ready", step), ready_rise.size(), 0);
    foreach (writes[index]) begin
      if (writes[index].cycle > cancel_cycle) begin
        fail($sformatf("%s: staging write in cycle %0d after the cancel", step, writes[index].cycle));
        break;
      end
    end
    if (rsp.stage_busy) fail($sformatf("%s: pass still busy", step));
  endtask

  // Commit while a finished tracking pass waits for its landing
  task automatic commit_over_ready(string step, int unsigned n);
    longint first;
    longint ready_cycle;
    start_pass(1'b1, n, 0);
    wait_cycles(TONES + PASS_TAIL + 4);
    if (!rsp.stage_ready) fail($sformatf("%s: tracking pass not complete", step));
    writes.delete();
    ready_rise.delete();
    start_pass(1'b0, n, 0);
    req.stage_cancel = 1'b1;
    first = first_read(cyc);
    ready_cycle = first + TONES + PASS_TAIL;
    next();
    if (rsp.stage_ready) fail($sformatf("%s: ready held after the commit", step));
    while (cyc < ready_cycle + 2) next();
    check_value($sformatf("%s: rises of ready", step), ready_rise.size(), 1);
    if (ready_rise.size() != 0) begin
      check_value($sformatf("%s: completion cycle", step), ready_rise[0], ready_cycle);
    end
    check_words(step, writes, 1'b0, n, 0, ready_cycle);
    req.landed = 1'b1;
    next();
  endtask

  initial begin
    static int unsigned lengths[6] = '{1024, 1040, 2046, 40000, 65520, 65534};

    done = 1'b0;
    errors = 0;
    rst_n = 1'b0;
    req = '0;
    req.n = WINDOW_BITS'(N_RESET);
    next_n = WINDOW_BITS'(N_RESET);
    next_offset = '0;
    late_cycle = -1;
    req.pass_offset = 'x;
    ready_before = 1'b0;
    wait (go);
    $display("tb_tone_stage: staging passes at %0d tones", TONES);

    // Release reset at a falling edge, so the next cycle is cycle 0
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    cyc = 0;

    // A commit during the clear pass reads from cycle T on
    choose_offsets();
    for (int tone = 0; tone < TONES; tone++) entries[tone] = '{w: 0, offset: 0, amp: 0, enable: 0};
    wait_cycles(9);
    run_pass("commit during the clear pass", 1'b0, 1024, 0);

    // Tracking and plain passes over every window length
    for (int round = 0; round < PASS_ROUNDS; round++) begin
      int unsigned n;
      n = lengths[round % 6];
      if (round % 4 == 0) write_table();
      choose_offsets();
      wait_cycles($urandom_range(0, 5));
      case (round % 3)
        0: run_pass($sformatf("tracking pass %0d, N %0d", round, n), 1'b1, n, 0);
        1: run_pass($sformatf("sweep pass %0d, N %0d", round, n), 1'b0, n,
                    $urandom_range(0, n - 1));
        default: run_pass($sformatf("commit pass %0d, N %0d", round, n), 1'b0, n, 0);
      endcase
    end
    $display("tb_tone_stage: %0d passes done, %0d mismatches", PASS_ROUNDS + 1, errors);

    // Commits that abandon tracking passes, early, mid-read and in the tail
    choose_offsets();
    commit_over_tracking("commit at the first read", 1024, 65520, 1, 1'b1);
    commit_over_tracking("commit mid-read", 1040, 1024, 30, 1'b1);
    commit_over_tracking("commit mid-read, no cancel", 65534, 2046, 17, 1'b0);
    commit_over_tracking("commit in the tail", 40000, 1040, TONES + 20, 1'b1);
    commit_over_ready("commit over a finished tracking pass", 1024);
    cancel_alone("cancel mid-read", 1024, 25);
    cancel_alone("cancel in the tail", 1040, TONES + 30);
    run_pass("tracking pass after the cancels", 1'b1, 1024, 0);

    $display("tb_tone_stage: done after %0d cycles, %0d mismatches", cyc, errors);
    done = 1'b1;
  end

endmodule
