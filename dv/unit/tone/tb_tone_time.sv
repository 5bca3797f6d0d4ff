// Tracking landings of the window sequencer

module tb_tone_time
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
  localparam longint PASS_CYCLES = TONES + STAGE_PIPE + 1;
  localparam int unsigned N_FIRST = 1024;
  localparam int unsigned N_SECOND = 1040;
  localparam int unsigned WRAP_LANDINGS = 15;
  localparam int unsigned PPS_WIDTH = 2;
  localparam longint WAIT_LIMIT = 100_000;
  localparam longint PPS_START_LEAD = 64;
  localparam logic [TIME_BITS-1:0] LOAD_FIRST = 64'h0000_0001_0000_0000;
  localparam logic [TIME_BITS-1:0] LOAD_SECOND = 64'h0000_0002_0000_0000;
  localparam logic [TIME_BITS-1:0] LOAD_THIRD = 64'h0000_0003_0000_0000;

  // Pending changes and settings as the reference sees them, by decision index
  typedef struct {
    bit     valid;
    longint index;
  } due_t;

  typedef struct {
    longint index;
    bit     from_idle;
  } start_t;

  typedef struct {
    longint index;
    bit     value;
  } mode_t;

  logic        rst_n;
  logic        pps;
  pps_cfg_t    pps_cfg;
  time_req_t   req;
  time_rsp_t   rsp;
  tick_t       tick;
  gen_ctl_t    gen_ctl;
  desc_push_t  desc_push;
  pps_status_t pps_status;
  time_flush_t flush;

  longint      cyc;

  // Register-file stand-in
  bit          drop_change;
  bit          drop_new_n;
  longint      host_rise;
  bit          host_off;
  bit          host_new_n;
  logic [WINDOW_BITS-1:0] host_n;
  bit          settings_pending;
  bit          settings_arrive;
  bit          settings_leave;
  bit          mode_written;

  // Reference state
  longint      epoch;
  int unsigned count;
  bit          loop_on;
  int unsigned n_active;
  bit          windows;
  longint      last_start;
  due_t        host_due;
  due_t        track_due;
  due_t        cut;
  longint      settings_due  [$];
  due_t        stop_due;
  bit          host_due_off;
  bit          host_due_new_n;
  int unsigned host_due_n;
  start_t      starts        [$];
  mode_t       modes         [$];
  longint      landed_at     [$];
  longint      track_landed_at[$];
  longint      settings_at   [$];
  int unsigned descriptors;
  int unsigned track_landings;

  tbx_time #(
      .CFG(CFG)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (req),
      .rsp       (rsp),
      .tick      (tick),
      .gen_ctl   (gen_ctl),
      .desc_push (desc_push),
      .pps       (pps),
      .pps_cfg   (pps_cfg),
      .pps_status(pps_status),
      .flush     (flush)
  );

  // Report a mismatch and stop after a few
  task automatic fail(string what);
    errors++;
    $error("tb_tone_time: cycle %0d: %s", cyc, what);
    if (errors >= 10) $fatal(1, "tb_tone_time: too many mismatches");
  endtask

  task automatic check_value(string what, longint got, longint expected);
    if (got != expected) fail($sformatf("%s: %0d, expected %0d", what, got, expected));
  endtask

  // Channel sample of the current cycle
  function automatic longint sample();
    return longint'(tick.count >> 3);
  endfunction

  // Mode as written up to channel sample last
  function automatic bit mode_at(longint last);
    bit value = 1'b0;
    foreach (modes[index]) if (modes[index].index <= last) value = modes[index].value;
    return value;
  endfunction

  // Check one descriptor against the rules
  task automatic check_descriptor();
    desc_t desc;
    longint s;
    bit command;
    bit from_idle;
    bit host_land;
    bit track_land;
    bit settle;
    bit first;

    desc = desc_push.desc;
    s = longint'(desc.timestamp >> 3);
    descriptors++;
    check_value("timestamp of the descriptor", desc.timestamp, tick.count - SAMPLES_PER_CYCLE);

    // Which start this is
    command = (starts.size() != 0 && starts[0].index == s);
    from_idle = command && starts[0].from_idle;
    if (command) void'(starts.pop_front());
    if (!command) begin
      if (!windows) fail($sformatf("window start at %0d while idle", s));
      check_value("boundary of the window", s, last_start + n_active);
      if (stop_due.valid && s >= stop_due.index) fail($sformatf("window start at %0d after a stop", s));
    end

    // What lands there
    if (track_due.valid && cut.valid && s >= cut.index) track_due.valid = 1'b0;
    host_land  = host_due.valid && s >= host_due.index;
    track_land = track_due.valid && s >= track_due.index;
    settle     = settings_due.size() != 0 && s >= settings_due[0];
    first      = command || host_land || settle;
    if (first) epoch++;
    if (host_land && host_due_off) loop_on = 1'b0;
    else if ((settle && mode_at(s - 1)) || (from_idle && mode_at(s - COMMAND_LEAD))) loop_on = 1'b1;
    if (track_land) begin
      count = (count + 1) % 16;
      track_landings++;
    end
    if (host_land && host_due_new_n) n_active = host_due_n;

    check_value($sformatf("epoch at %0d", s), desc.epoch, epoch);
    check_value($sformatf("N at %0d", s), desc.n, n_active);
    check_value($sformatf("first-of-epoch at %0d", s), desc.first, first);
    check_value($sformatf("sweep index at %0d", s), desc.sweep, 0);
    check_value($sformatf("loop on at %0d", s), desc.tag.track, loop_on);
    check_value($sformatf("landing count at %0d", s), desc.tag.count, count);
    check_value($sformatf("tracking landing at %0d", s), desc.tag.land, track_land);
    check_value($sformatf("host landing at %0d", s), desc.tag.clear, host_land);
    check_value($sformatf("loop status at %0d", s), rsp.track_on, loop_on);

    // Pulses of the landings, in their cycles
    check_value($sformatf("tracking landing pulses at %0d", s), track_landed_at.size(), track_land);
    if (track_land && track_landed_at.size() != 0) begin
      check_value("cycle of the tracking landing pulse", track_landed_at[0], 8 * s);
    end
    check_value($sformatf("host landing pulses at %0d", s), landed_at.size(), host_land);
    if (host_land && landed_at.size() != 0) begin
      check_value("cycle of the host landing pulse", landed_at[0], 8 * s - SAMPLES_PER_CYCLE);
    end
    check_value($sformatf("settings landing pulses at %0d", s), settings_at.size(), settle);
    track_landed_at.delete();
    landed_at.delete();
    settings_at.delete();

    if (host_land) begin
      host_due.valid = 1'b0;
      cut.valid = 1'b0;
    end
    if (track_land) track_due.valid = 1'b0;
    if (settle) void'(settings_due.pop_front());
    windows = 1'b1;
    last_start = s;
  endtask

  // Step one cycle, act for the register file and check what the sequencer gives
  task automatic next();
    @(negedge clk);
    cyc++;
    req.start = 1'b0;
    req.stop = 1'b0;
    req.change_cancel = 1'b0;
    pps_cfg.arm = 1'b0;
    req.track_on_next = mode_written;
    if (drop_change) begin
      req.change_ready = 1'b0;
      req.change_track = 1'b0;
      req.change_off   = 1'b0;
      drop_change      = 1'b0;
    end
    if (drop_new_n) begin
      req.change_new_n = 1'b0;
      drop_new_n       = 1'b0;
    end
    if (cyc == host_rise) begin
      req.change_ready = 1'b1;
      req.change_off   = host_off;
      host_due         = '{valid: 1'b1, index: sample() + COMMAND_LEAD};
      host_due_off     = host_off;
      host_due_new_n   = host_new_n;
      host_due_n       = host_n;
    end
    if (settings_arrive) settings_pending = 1'b1;
    if (settings_leave) settings_pending = 1'b0;
    settings_arrive = 1'b0;
    settings_leave  = 1'b0;

    // Landings reported to the register file
    if (rsp.landed) begin
      landed_at.push_back(longint'(tick.count));
      drop_change = 1'b1;
      drop_new_n  = 1'b1;
    end
    if (rsp.track_landed) begin
      track_landed_at.push_back(longint'(tick.count));
      drop_change = 1'b1;
    end
    if (rsp.settings_landed) begin
      settings_at.push_back(longint'(tick.count));
      settings_leave = 1'b1;
    end
    req.settings_ready = settings_pending && !rsp.settings_landed;

    if (desc_push.push) check_descriptor();
    if (gen_ctl.win_start && gen_ctl.land && tick.cs_first) begin
      if (gen_ctl.track_land != rsp.track_landed) fail("tracking landing mark of the lanes");
    end
  endtask

  task automatic wait_cycles(longint cycles);
    repeat (cycles) next();
  endtask

  // Wait for cycle half (0 or 1) of channel sample s
  task automatic wait_sample(longint s, int half);
    if (sample() > s) fail($sformatf("channel sample %0d already passed", s));
    if (s - sample() > WAIT_LIMIT) $fatal(1, "tb_tone_time: channel sample %0d never comes", s);
    while (longint'(tick.count) < 8 * s + 4 * half) next();
  endtask

  // Commands as the register file gives them
  task automatic start();
    while (!rsp.start_allowed) next();
    req.start = 1'b1;
    starts.push_back('{index: sample() + COMMAND_LEAD, from_idle: rsp.state == SEQ_IDLE});
    if (rsp.state == SEQ_IDLE) stop_due.valid = 1'b0;
  endtask

  task automatic stop();
    req.stop = 1'b1;
    stop_due = '{valid: 1'b1, index: sample() + COMMAND_LEAD};
  endtask

  task automatic wait_idle();
    while (rsp.state != SEQ_IDLE) next();
    windows = 1'b0;
  endtask

  // A tracking pass completes in this cycle
  task automatic track_ready();
    if (req.change_ready) fail("tracking pass over a pending change");
    req.change_ready = 1'b1;
    req.change_track = 1'b1;
    track_due = '{valid: 1'b1, index: sample() + COMMAND_LEAD};
  endtask

  // A commit or the return to OFF completes in this cycle, and its pass completes later
  task automatic commit(bit off, bit new_n, int unsigned n, longint pass_cycles = PASS_CYCLES);
    req.change_cancel = 1'b1;
    cut = '{valid: 1'b1, index: sample() + COMMAND_LEAD};
    if (req.change_ready && req.change_track) drop_change = 1'b1;
    host_rise  = cyc + pass_cycles;
    host_off   = off;
    host_new_n = new_n;
    host_n     = WINDOW_BITS'(n);
  endtask

  // Apply the N of a commit from the cycle after it
  task automatic commit_n();
    next();
    req.change_new_n = host_new_n;
    req.n_pending    = host_n;
  endtask

  // A settings write completes in this cycle, with the loop setting it leaves
  // The register file shows the mode from the next cycle on.
  task automatic write_settings(bit mode);
    if (rsp.state != SEQ_IDLE || settings_pending) begin
      if (settings_pending) fail("settings written while pending");
      req.settings_ready = 1'b1;
      settings_arrive = 1'b1;
      settings_due.push_back(sample() + COMMAND_LEAD);
    end
    mode_written = mode;
    modes.push_back('{index: sample(), value: mode});
  endtask

  // A mode write that joins pending settings
  task automatic join_mode(bit mode);
    if (!settings_pending) fail("mode joined no pending settings");
    mode_written = mode;
    modes.push_back('{index: sample(), value: mode});
  endtask

  // Arm a start that loads the counter with load_time
  // PPS is disabled for a few cycles first, so the qualifier acquires again.
  task automatic pps_arm(logic [TIME_BITS-1:0] load_time);
    pps_cfg.enable = 1'b0;
    wait_cycles(4);
    pps_cfg.enable = 1'b1;
    while (!rsp.start_allowed) next();
    pps_cfg.load_time = load_time;
    pps_cfg.arm = 1'b1;
    next();
  endtask

  // Send the pulse that takes the armed start, from this cycle on
  task automatic pps_pulse(logic [TIME_BITS-1:0] load_time);
    pps = 1'b1;
    starts.push_back('{index: longint'(load_time >> 3) + PPS_START_LEAD, from_idle: 1'b1});
    stop_due.valid = 1'b0;
    wait_cycles(PPS_WIDTH + 2);
    pps = 1'b0;
    for (int cycle = 0; cycle < 8 && tick.count < load_time; cycle++) next();
    check_value("counter after the load", longint'(tick.count >> 4), longint'(load_time >> 4));
  endtask

  // The mode written OFF while the loop is on, which is a change and no setting
  task automatic write_off();
    mode_written = 1'b0;
    modes.push_back('{index: sample(), value: 1'b0});
  endtask

  initial begin
    longint s0;
    longint boundary;
    longint track_before;

    done = 1'b0;
    errors = 0;
    rst_n = 1'b0;
    pps = 1'b0;
    pps_cfg = '0;
    pps_cfg.enable = 1'b1;
    pps_cfg.min_width = 16'(PPS_WIDTH);
    pps_cfg.period = 32'd1_800_000_000;
    pps_cfg.tolerance = 16'd1800;
    req = '0;
    req.delay = DELAY_BITS'(DELAY_RESET);
    req.n_pending = WINDOW_BITS'(N_FIRST);
    drop_change = 1'b0;
    drop_new_n = 1'b0;
    host_rise = -1;
    settings_pending = 1'b0;
    settings_arrive = 1'b0;
    settings_leave = 1'b0;
    mode_written = 1'b0;
    epoch = 0;
    count = 0;
    loop_on = 1'b0;
    n_active = N_RESET;
    windows = 1'b0;
    descriptors = 0;
    track_landings = 0;
    wait (go);
    $display("tb_tone_time: tracking landings of the sequencer");

    // Release reset at a falling edge, so the next cycle is cycle 0
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    cyc = 0;
    wait_cycles(200);

    // Land N = 1,024 from idle, with the loop on from the next start
    req.change_new_n = 1'b1;
    host_new_n = 1'b1;
    host_n = WINDOW_BITS'(N_FIRST);
    host_off = 1'b0;
    host_rise = cyc + 1;
    write_settings(1'b1);
    next();
    wait_cycles(4);
    start();
    s0 = sample() + COMMAND_LEAD;
    wait_sample(s0 + 1, 0);
    check_value("descriptors after the first start", descriptors, 1);

    // A tracking pass mid-window lands at the next boundary
    $display("tb_tone_time: tracking landings at boundaries");
    wait_sample(s0 + 300, 1);
    track_ready();
    boundary = s0 + N_FIRST;

    // Decided exactly at a boundary, and one channel sample too late for it
    wait_sample(boundary + N_FIRST - 4, 1);
    track_ready();
    boundary += N_FIRST;
    wait_sample(boundary + N_FIRST - 3, 0);
    track_ready();
    boundary += 2 * N_FIRST;
    wait_sample(boundary + 1, 0);
    check_value("tracking landings so far", track_landings, 3);

    // A commit three channel samples before the landing start lets the landing happen
    $display("tb_tone_time: commits that cancel tracking changes");
    wait_sample(boundary + 200, 0);
    track_ready();
    boundary += N_FIRST;
    wait_sample(boundary - 3, 1);
    commit(1'b0, 1'b1, N_SECOND);
    commit_n();
    wait_sample(boundary + 1, 0);
    check_value("tracking landing three samples after a commit", track_landings, 4);
    boundary += N_FIRST;
    wait_sample(boundary + 1, 0);

    // A commit four channel samples before it cuts the landing
    wait_sample(boundary + 100, 1);
    track_ready();
    boundary += N_SECOND;
    wait_sample(boundary - 4, 1);
    commit(1'b0, 1'b0, N_SECOND);
    commit_n();
    boundary += N_SECOND;
    wait_sample(boundary + 1, 0);
    check_value("tracking landing cut by a commit", track_landings, 4);

    // Settings and a tracking change landing at one start
    $display("tb_tone_time: settings and tracking landings together");
    wait_sample(boundary + 500, 0);
    write_settings(1'b1);
    wait_sample(boundary + 600, 1);
    track_ready();
    boundary += N_SECOND;
    wait_sample(boundary + 1, 0);

    // A tracking change due at a stop boundary waits for the next start from idle
    $display("tb_tone_time: stop, start from idle and restart");
    wait_sample(boundary + N_SECOND - 100, 0);
    track_ready();
    next();
    stop();
    wait_idle();
    track_before = track_landings;
    wait_cycles(50);
    start();
    s0 = sample() + COMMAND_LEAD;
    wait_sample(s0 + 1, 0);
    check_value("tracking landing at a start from idle", track_landings, track_before + 1);

    // A restart lands a tracking change
    wait_sample(s0 + 100, 0);
    track_ready();
    wait_sample(s0 + 200, 1);
    start();
    s0 = sample() + COMMAND_LEAD;
    wait_sample(s0 + 1, 0);
    check_value("tracking landing at a restart", track_landings, track_before + 2);

    // The return to OFF cancels a tracking change and lands with a new epoch
    $display("tb_tone_time: return to OFF, then on again by a settings landing");
    wait_sample(s0 + 50, 0);
    track_ready();
    wait_sample(s0 + 100, 1);
    write_off();
    commit(1'b1, 1'b0, N_SECOND);
    commit_n();
    boundary = s0 + N_SECOND;
    wait_sample(boundary + 1, 0);
    check_value("loop off after the return to OFF", rsp.track_on, 0);

    // A mode written in the channel sample of the landing start waits for a later start
    wait_sample(boundary + 300, 1);
    write_settings(1'b0);
    boundary += N_SECOND;
    wait_sample(boundary, 0);
    write_settings(1'b1);
    wait_sample(boundary + 1, 0);
    check_value("loop off at the settings landing before the mode write", rsp.track_on, 0);
    boundary += N_SECOND;
    wait_sample(boundary + 1, 0);
    check_value("loop on after the settings landing", rsp.track_on, 1);

    // A mode written in the last cycle before the landing start joins the settings
    wait_sample(boundary + 100, 0);
    write_off();
    commit(1'b1, 1'b0, N_SECOND);
    commit_n();
    boundary += N_SECOND;
    wait_sample(boundary + 300, 1);
    write_settings(1'b0);
    boundary += N_SECOND;
    wait_sample(boundary - 1, 1);
    join_mode(1'b1);
    wait_sample(boundary + 1, 0);
    check_value("loop on after a mode write joined the settings", rsp.track_on, 1);

    // Enough landings to wrap the count
    $display("tb_tone_time: %0d landings to wrap the count", WRAP_LANDINGS);
    for (int landing = 0; landing < WRAP_LANDINGS; landing++) begin
      wait_sample(boundary + $urandom_range(10, N_SECOND - 5), $urandom_range(0, 1));
      track_ready();
      boundary += N_SECOND;
      wait_sample(boundary + 1, 0);
    end
    stop();
    wait_idle();

    // A PPS start lands a tracking change that waited while idle
    $display("tb_tone_time: PPS starts");
    track_before = track_landings;
    track_ready();
    wait_cycles(20);
    pps_arm(LOAD_FIRST);
    wait_cycles(10);
    pps_pulse(LOAD_FIRST);
    s0 = longint'(LOAD_FIRST >> 3) + PPS_START_LEAD;
    wait_sample(s0 + 1, 0);
    check_value("tracking landing at a PPS start", track_landings, track_before + 1);
    wait_sample(s0 + 200, 0);
    stop();
    wait_idle();

    // A commit while idle cuts a waiting tracking change, and lands at the PPS start alone
    track_ready();
    wait_cycles(20);
    commit(1'b0, 1'b1, N_FIRST);
    commit_n();
    wait_cycles(PASS_CYCLES + 10);
    pps_arm(LOAD_SECOND);
    wait_cycles(10);
    pps_pulse(LOAD_SECOND);
    s0 = longint'(LOAD_SECOND >> 3) + PPS_START_LEAD;
    wait_sample(s0 + 1, 0);
    check_value("tracking landing cut before a PPS start", track_landings, track_before + 1);
    wait_sample(s0 + 200, 0);
    stop();
    wait_idle();

    // A load drops a planned tracking landing that a commit had cancelled after its plan
    // The commit's pass takes as long as at 1,024 tones, so it completes after the PPS start.
    start();
    s0 = sample() + COMMAND_LEAD;
    boundary = s0 + N_FIRST;
    wait_sample(s0 + 300, 0);
    track_ready();
    pps_arm(LOAD_THIRD);
    wait_sample(boundary - 3, 0);
    pps = 1'b1;
    next();
    commit(1'b0, 1'b0, N_FIRST, MAX_TONES + STAGE_PIPE + 1);
    commit_n();
    pps_pulse(LOAD_THIRD);
    s0 = longint'(LOAD_THIRD >> 3) + PPS_START_LEAD;
    wait_sample(s0 + N_FIRST + 1, 0);
    check_value("planned tracking landing dropped by the load", track_landings, track_before + 1);
    wait_sample(s0 + N_FIRST + 200, 0);
    stop();
    wait_idle();
    wait_cycles(100);

    if (starts.size() != 0) fail("a start never happened");
    if (track_due.valid || host_due.valid || settings_due.size() != 0) begin
      fail("a landing never happened");
    end
    $display("tb_tone_time: done after %0d cycles, %0d descriptors, %0d tracking landings, %0d mismatches",
             cyc, descriptors, track_landings, errors);
    done = 1'b1;
  end

endmodule
