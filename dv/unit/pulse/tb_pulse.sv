// Pulse trigger unit testbench

module tb_pulse_env
  import tbx_pkg::*;
  import tb_unit_pkg::*;
#(
    parameter cfg_t CFG = CFG_SMALL,
    parameter logic [31:0] SEED = 32'h1
) (
    input  logic        clk,
    output logic        done,
    output int unsigned faults
);

  localparam int unsigned TONES = CFG.tones;
  localparam int unsigned PAIRS = TONES / 2;
  localparam int READY_REL = PAIRS + TRACK_LEAD;
  localparam int STAGE_PULSE = STAGE_MEASURE + PULSE_LEAD;
  localparam int ACCESS_LIMIT = 4;
  localparam int ACCESS_TIMEOUT = TONES / 2 + 64;
  localparam int SOON_LEAD = 4;
  localparam int PRE_CYCLES = 16;
  localparam int END_CYCLES = 6;
  localparam int MAX_ACCESSES = 8;
  localparam int MAX_EVENTS = TONES;
  localparam int MISMATCH_PRINTS = 30;

  typedef struct {
    longint      in_cycle;
    int          window;
    int          pair;
    pulse_bits_t value;
  } expected_pulse_t;

  typedef struct {
    longint      in_cycle;
    int          window;
    int          pair;
    event_pair_t value;
  } expected_event_t;

  typedef struct {
    logic         on;
    logic         first;
    logic [31:0]  seq;
    logic [2:0]   flags;
    int           lead;
    int           reset_at;
    int           reset_length;
    capture_cfg_t cfg;
    capture_cfg_t junk_cfg;
    int           triggers;
    int           truncated;
    int           aborted;
    int           events;
    int           accesses;
  } window_t;

  typedef struct {
    int          rel;
    logic        write;
    int          tone;
    int          word;
    logic [31:0] value;
  } access_t;

  logic rst_n;
  drain_pair_t drain;
  logic drain_soon;
  frame_hdr_t drain_hdr;
  pulse_in_t pulse_in;
  capture_ctl_t ctl;
  pulse_bits_t pulse_bits;
  event_pair_t events;
  capture_status_t status;
  logic drain_start;

  tbx_pulse #(
      .CFG(CFG)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .drain      (drain),
      .drain_soon (drain_soon),
      .drain_hdr  (drain_hdr),
      .pulse_in   (pulse_in),
      .ctl        (ctl),
      .drain_start(drain_start),
      .pulse_bits (pulse_bits),
      .events     (events),
      .status     (status)
  );

  // Check the drain start passed on to the event store
  a_drain_start :
  assert property (@(posedge clk) disable iff (!rst_n) drain_start == (drain.valid && drain.first))
  else $error("tb_pulse: drain start %0b for a pair with valid %0b and first %0b", drain_start, drain.valid,
                  drain.first);

  string label;
  string vectors;
  int fd;
  int received_fd;
  int received_count;
  int line_number;
  logic [31:0] rng;

  // The window being driven
  window_t w;
  logic tone_sat[TONES];
  logic signed [MEASURE_BITS-1:0] tone_meas[TONES];
  logic tone_retune[TONES];
  logic tone_pulse[TONES];
  logic tone_trigger[TONES];
  event_t tone_event[TONES];
  logic tone_ends[TONES];
  access_t window_access[MAX_ACCESSES];

  // Expectations that the checker consumes by cycle
  expected_pulse_t expected_pulses[$];
  expected_event_t expected_events[$];
  int aborted_due[longint];

  // Progress
  longint cycle;
  longint edges;
  longint busy_start;
  longint busy_end;
  bit release_pending;
  bit access_pending;
  int reset_edges;
  int window_number;
  int count_triggers;
  int count_truncated;
  int pulses_checked;
  int pulse_records;
  int event_pairs_checked;
  int events_checked;
  int aborted_checked;
  int accesses_done;
  int waited_accesses;
  int resets;
  int worst_access;

  function automatic void fault(string message);
    faults++;
    if (faults <= MISMATCH_PRINTS) $display("ERROR tb_pulse[%s]: cycle %0d: %s", label, cycle, message);
  endfunction

  function automatic logic [31:0] next_random();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  // Random payload for fields whose valid is low
  function automatic drain_pair_t junk_drain();
    logic [(($bits(drain_pair_t) + 31) / 32) * 32 - 1:0] wide;
    for (int i = 0; i < $bits(wide) / 32; i++) wide[32*i+:32] = next_random();
    junk_drain = drain_pair_t'(wide[$bits(drain_pair_t)-1:0]);
    junk_drain.valid = 1'b0;
  endfunction

  function automatic frame_hdr_t junk_hdr();
    logic [(($bits(frame_hdr_t) + 31) / 32) * 32 - 1:0] wide;
    for (int i = 0; i < $bits(wide) / 32; i++) wide[32*i+:32] = next_random();
    junk_hdr = frame_hdr_t'(wide[$bits(frame_hdr_t)-1:0]);
  endfunction

  function automatic pulse_in_t junk_pulse_in();
    junk_pulse_in = pulse_in_t'({next_random(), next_random()});
    junk_pulse_in.valid = 1'b0;
  endfunction

  function automatic string describe(event_t value);
    return $sformatf(
        "tone %0d seq %0d length %0d peak_pos %0d trunc %b flag %b retune %b peak %0d area %0d baseline %0d",
        value.tone, value.trigger_seq, value.length, value.peak_pos, value.truncated, value.flagged, value.retuned,
        value.peak, value.area, $signed(value.baseline));
  endfunction

  function automatic capture_cfg_t make_cfg(int negative, int gain, int end_shift, int holdoff, int max_length,
                                            int warmup, int veto, int coincidence);
    make_cfg.negative = 1'(negative);
    make_cfg.veto = 1'(veto);
    make_cfg.gain = 4'(gain);
    make_cfg.end_shift = 4'(end_shift);
    make_cfg.holdoff = PULSE_COUNT_BITS'(holdoff);
    make_cfg.max_length = PULSE_COUNT_BITS'(max_length);
    make_cfg.warmup = PULSE_COUNT_BITS'(warmup);
    make_cfg.coincidence = COINCIDENCE_BITS'(coincidence);
  endfunction

  // Compare one event half of a pair
  function automatic void check_event(expected_event_t head, int lane, logic seen_valid, event_t seen,
                                      logic expect_valid, event_t expected);
    int tone = 2 * head.pair + lane;
    if (seen_valid !== expect_valid) begin
      fault($sformatf("window %0d tone %0d: event valid %b, expected %b", head.window, tone, seen_valid,
                      expect_valid));
      if (expect_valid) $display("    expected %s", describe(expected));
      else $display("    seen     %s", describe(seen));
      return;
    end
    if (!expect_valid) return;
    if (received_fd != 0) begin
      $fwrite(received_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", head.window, seen.tone, seen.trigger_seq,
              seen.length, seen.peak_pos, seen.truncated, seen.flagged, seen.retuned, seen.peak, seen.area,
              $signed(seen.baseline));
      received_count++;
    end
    if ($isunknown(seen) || seen !== expected) begin
      fault($sformatf("window %0d tone %0d: event differs", head.window, tone));
      $display("    seen     %s\n    expected %s", describe(seen), describe(expected));
      return;
    end
    events_checked++;
  endfunction

  // Check every output in every cycle
  task automatic check_cycle();
    expected_pulse_t pulse_head;
    expected_event_t event_head;
    longint now = cycle;

    if (rst_n !== 1'b1) begin
      reset_edges++;
      expected_pulses.delete();
      expected_events.delete();
      aborted_due.delete();
      count_triggers = 0;
      count_truncated = 0;
      if (reset_edges > 1) begin
        if (pulse_bits.valid !== 1'b0) fault($sformatf("pulse_bits.valid %b in reset", pulse_bits.valid));
        if (events.valid !== 1'b0) fault($sformatf("events.valid %b in reset", events.valid));
        if (status.region_done !== 1'b0) fault($sformatf("region_done %b in reset", status.region_done));
      end
      return;
    end
    reset_edges = 0;

    // Pulse bits at stage 10 of each pair
    if ($isunknown(pulse_bits)) fault($sformatf("pulse_bits has unknown bits: %b", pulse_bits));
    if (expected_pulses.size() > 0 && expected_pulses[0].in_cycle == now) begin
      pulse_head = expected_pulses.pop_front();
      if (pulse_bits !== pulse_head.value)
        fault($sformatf("window %0d pair %0d: pulse bits %b, expected %b", pulse_head.window, pulse_head.pair,
                        pulse_bits, pulse_head.value));
      else pulses_checked++;
      pulse_records += int'(pulse_head.value.low) + int'(pulse_head.value.high);
    end else if (pulse_bits.valid !== 1'b0) begin
      fault("pulse bits with none expected");
    end

    // Event pairs at STAGE_EVENT of each pair
    if ($isunknown({events.valid, events.first, events.last, events.triggers, events.low_valid, events.high_valid}))
      fault("event pair controls unknown");
    if (expected_events.size() > 0 && expected_events[0].in_cycle == now) begin
      event_head = expected_events.pop_front();
      if (events.valid !== 1'b1 || events.first !== event_head.value.first || events.last !== event_head.value.last
          || events.triggers !== event_head.value.triggers)
        fault($sformatf("window %0d pair %0d: valid %b first %b last %b triggers %0d, expected 1 %b %b %0d",
                        event_head.window, event_head.pair, events.valid, events.first, events.last,
                        events.triggers, event_head.value.first, event_head.value.last, event_head.value.triggers));
      check_event(event_head, 0, events.low_valid, events.low, event_head.value.low_valid, event_head.value.low);
      check_event(event_head, 1, events.high_valid, events.high, event_head.value.high_valid, event_head.value.high);
      event_pairs_checked++;
    end else if (events.valid !== 1'b0) begin
      fault("event pair with none expected");
    end
    while (expected_pulses.size() > 0 && expected_pulses[0].in_cycle < now) begin
      pulse_head = expected_pulses.pop_front();
      fault($sformatf("window %0d pair %0d: pulse bits never came", pulse_head.window, pulse_head.pair));
    end
    while (expected_events.size() > 0 && expected_events[0].in_cycle < now) begin
      event_head = expected_events.pop_front();
      fault($sformatf("window %0d pair %0d: event pair never came", event_head.window, event_head.pair));
    end

    // Aborted pulses in cycle c_d + 1 of a clearing window only
    if ($isunknown(status.aborted)) fault("aborted count unknown");
    else if (aborted_due.exists(now)) begin
      if (int'(status.aborted) != aborted_due[now])
        fault($sformatf("aborted count %0d, expected %0d", status.aborted, aborted_due[now]));
      else aborted_checked++;
      aborted_due.delete(now);
    end else if (status.aborted != '0) begin
      fault($sformatf("aborted count %0d outside c_d + 1 of a clearing window", status.aborted));
    end

    // Check that the region answers only an access
    if ($isunknown(status.region_done)) fault("region_done unknown");
    if (status.region_done === 1'b1 && !access_pending) fault("region_done with no access");

    // Sum the counter pulses
    if ($isunknown({status.triggers, status.truncated})) begin
      fault("counter pulses unknown");
    end else begin
      if (status.triggers > 2 || status.truncated > 2)
        fault($sformatf("counter pulses %0d %0d exceed two", status.triggers, status.truncated));
      if (status.triggers !== events.triggers)
        fault($sformatf("trigger count %0d differs from the event pair's %0d", status.triggers, events.triggers));
      count_triggers += int'(status.triggers);
      count_truncated += int'(status.truncated);
    end
  endtask

  always @(posedge clk) begin
    edges++;
    if (edges > 1) check_cycle();
    cycle <= cycle + 1;
  end

  // Drivers, called at a falling edge
  task automatic apply_release();
    if (release_pending) begin
      rst_n = 1'b1;
      release_pending = 1'b0;
    end
  endtask

  task automatic drive_idle();
    drain = junk_drain();
    drain_soon = 1'b0;
    drain_hdr = junk_hdr();
    pulse_in = junk_pulse_in();
  endtask

  task automatic next_cycle();
    @(negedge clk);
    apply_release();
    drive_idle();
  endtask

  // Hold a region access until region_done, from a falling edge
  task automatic access_body(input bit gap, input access_t access, output logic [31:0] rdata,
                             output longint issued, output longint answered, output bit lost);
    issued = cycle;
    answered = -1;
    lost = 1'b0;
    rdata = 'x;
    ctl.region_access = 1'b1;
    ctl.region_write = access.write;
    ctl.region_tone = TONE_INDEX_BITS'(access.tone);
    ctl.region_word = 2'(access.word);
    ctl.region_wdata = access.write ? access.value : next_random();
    access_pending = 1'b1;
    forever begin
      @(posedge clk);
      if (rst_n !== 1'b1) begin
        lost = 1'b1;
        break;
      end
      if (status.region_done === 1'b1) begin
        answered = cycle;
        rdata = status.region_rdata;
        break;
      end
      if (cycle > issued + ACCESS_TIMEOUT) begin
        fault($sformatf("region access to tone %0d word %0d never answered", access.tone, access.word));
        lost = 1'b1;
        break;
      end
      @(negedge clk);
      if (gap) begin
        apply_release();
        drive_idle();
      end
    end
    @(negedge clk);
    if (gap) begin
      apply_release();
      drive_idle();
    end
    access_pending = 1'b0;
    ctl.region_access = 1'b0;
    ctl.region_write = 1'(next_random());
    ctl.region_tone = TONE_INDEX_BITS'(next_random());
    ctl.region_word = 2'(next_random());
    ctl.region_wdata = next_random();
  endtask

  function automatic void check_access(access_t access, logic [31:0] rdata, longint issued, longint answered,
                                       bit in_window);
    string what = $sformatf("%s of tone %0d word %0d", access.write ? "write" : "read", access.tone, access.word);
    accesses_done++;
    if (answered - issued > worst_access) worst_access = int'(answered - issued);
    if (in_window && issued >= busy_start && issued <= busy_end) begin
      waited_accesses++;
      if (answered <= busy_end || answered > busy_end + ACCESS_LIMIT)
        fault($sformatf("%s made %0d cycles into a busy span of %0d cycles answered %0d cycles after it ends",
                        what, issued - busy_start, busy_end - busy_start + 1, answered - busy_end));
    end else if (answered - issued > ACCESS_LIMIT) begin
      fault($sformatf("%s answered after %0d cycles with the region free", what, answered - issued));
    end
    if (!access.write) begin
      if ($isunknown(rdata)) fault($sformatf("%s gave unknown data %h", what, rdata));
      else if (rdata !== access.value) fault($sformatf("%s gave %h, expected %h", what, rdata, access.value));
    end
  endfunction

  task automatic gap_access(input access_t access);
    logic [31:0] rdata;
    longint issued;
    longint answered;
    bit lost;
    next_cycle();
    access_body(1'b1, access, rdata, issued, answered, lost);
    if (lost) fault("gap access lost");
    else check_access(access, rdata, issued, answered, 1'b0);
  endtask

  // Drive one window from PRE_CYCLES before its drain to the end of its busy span
  task automatic drive_window(input longint cd);
    int end_rel = READY_REL + END_CYCLES;
    int pair;
    expected_pulse_t pulse_entry;
    expected_event_t event_entry;

    for (int rel = -PRE_CYCLES; rel <= end_rel; rel++) begin
      if (rel > -PRE_CYCLES) @(negedge clk);
      apply_release();

      // Reset in the middle of the drain
      if (w.reset_at >= 0 && rel == w.reset_at) begin
        drive_idle();
        rst_n = 1'b0;
        resets++;
        $display("tb_pulse[%s]: reset in cycle %0d of window %0d's drain for %0d cycles", label, rel, window_number,
                 w.reset_length);
        repeat (w.reset_length - 1) begin
          @(negedge clk);
          drive_idle();
        end
        release_pending = 1'b1;
        return;
      end

      drain_soon = (rel == -SOON_LEAD);
      if (rel >= 0 && rel < int'(PAIRS)) begin
        drain = junk_drain();
        drain.valid = 1'b1;
        drain.first = (rel == 0);
        drain.last = (rel == int'(PAIRS) - 1);
        drain.win.win_flags = w.flags;
        drain.low.sat = tone_sat[2*rel];
        drain.high.sat = tone_sat[2*rel+1];
        drain_hdr = junk_hdr();
        drain_hdr.seq = w.seq;
        drain_hdr.first = w.first;
        drain_hdr.win_flags = 8'(w.flags);
        drain_hdr.capture.on = w.on;
      end else begin
        drain = junk_drain();
        drain_hdr = junk_hdr();
      end
      if (rel == 0 && w.first) aborted_due[cycle + 1] = w.aborted;

      // Measurements at stage 8, as the loop sends them
      pair = rel - int'(STAGE_MEASURE);
      if (pair >= 0 && pair < int'(PAIRS)) begin
        pulse_in.valid = 1'b1;
        pulse_in.low = '{retune: tone_retune[2*pair], meas: tone_meas[2*pair]};
        pulse_in.high = '{retune: tone_retune[2*pair+1], meas: tone_meas[2*pair+1]};
        pulse_entry.in_cycle = cycle + PULSE_LEAD;
        pulse_entry.window = window_number;
        pulse_entry.pair = pair;
        pulse_entry.value = '{valid: 1'b1, high: tone_pulse[2*pair+1], low: tone_pulse[2*pair]};
        expected_pulses.push_back(pulse_entry);
        event_entry.in_cycle = cycle + STAGE_EVENT - STAGE_MEASURE;
        event_entry.window = window_number;
        event_entry.pair = pair;
        event_entry.value = '0;
        event_entry.value.valid = 1'b1;
        event_entry.value.first = (pair == 0);
        event_entry.value.last = (pair == int'(PAIRS) - 1);
        event_entry.value.triggers = 2'(int'(tone_trigger[2*pair]) + int'(tone_trigger[2*pair+1]));
        event_entry.value.low_valid = tone_ends[2*pair];
        event_entry.value.high_valid = tone_ends[2*pair+1];
        event_entry.value.low = tone_event[2*pair];
        event_entry.value.high = tone_event[2*pair+1];
        expected_events.push_back(event_entry);
      end else begin
        pulse_in = junk_pulse_in();
      end

      // Drive the settings in force in cycle c_d, others around it
      if (rel >= -w.lead && rel <= 0) ctl.cfg = w.cfg;
      else if (rel > 0) ctl.cfg = w.junk_cfg;
    end
  endtask

  task automatic window_accesses(input longint cd);
    logic [31:0] rdata;
    longint issued;
    longint answered;
    bit lost;
    for (int k = 0; k < w.accesses; k++) begin
      while (cycle < cd + window_access[k].rel) @(negedge clk);
      access_body(1'b0, window_access[k], rdata, issued, answered, lost);
      if (!lost) check_access(window_access[k], rdata, issued, answered, 1'b1);
    end
  endtask

  // Read one window and its expected values
  task automatic read_window(string line);
    string text;
    string keyword;
    int items;
    int value[16];
    longint area;
    longint seq;
    event_t entry;

    items = $sscanf(line, "%s %d %d %d %d %d %d %d", keyword, value[0], value[1], seq, value[2], value[3], value[4],
                    value[5]);
    if (items != 8) $fatal(1, "tb_pulse[%s]: line %0d: bad window line", label, line_number);
    w.on = 1'(value[0]);
    w.first = 1'(value[1]);
    w.seq = 32'(seq);
    w.flags = 3'(value[2]);
    w.lead = value[3];
    w.reset_at = value[4];
    w.reset_length = value[5];

    void'($fgets(text, fd));
    line_number++;
    items = $sscanf(text, "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d", keyword, value[0], value[1],
                    value[2], value[3], value[4], value[5], value[6], value[7], value[8], value[9], value[10],
                    value[11], value[12], value[13], value[14], value[15]);
    if (items != 17 || keyword != "settings") $fatal(1, "tb_pulse[%s]: line %0d: bad settings", label, line_number);
    w.cfg = make_cfg(value[0], value[1], value[2], value[3], value[4], value[5], value[6], value[7]);
    w.junk_cfg = make_cfg(value[8], value[9], value[10], value[11], value[12], value[13], value[14], value[15]);

    void'($fgets(text, fd));
    line_number++;
    items = $sscanf(text, "%s %d %d %d %d %d", keyword, value[0], value[1], value[2], value[3], value[4]);
    if (items != 6 || keyword != "expect") $fatal(1, "tb_pulse[%s]: line %0d: bad expect line", label, line_number);
    w.triggers = value[0];
    w.truncated = value[1];
    w.aborted = value[2];
    w.events = value[3];
    w.accesses = value[4];
    if (w.accesses > MAX_ACCESSES) $fatal(1, "tb_pulse[%s]: line %0d: too many accesses", label, line_number);
    if (w.events > MAX_EVENTS) $fatal(1, "tb_pulse[%s]: line %0d: too many events", label, line_number);

    for (int tone = 0; tone < int'(TONES); tone++) begin
      void'($fgets(text, fd));
      line_number++;
      items = $sscanf(text, "%d %d %d %d %d", value[0], value[1], value[2], value[3], value[4]);
      if (items != 5) $fatal(1, "tb_pulse[%s]: line %0d: bad tone line", label, line_number);
      tone_sat[tone] = 1'(value[0]);
      tone_meas[tone] = MEASURE_BITS'(value[1]);
      tone_retune[tone] = 1'(value[2]);
      tone_pulse[tone] = 1'(value[3]);
      tone_trigger[tone] = 1'(value[4]);
      tone_ends[tone] = 1'b0;
      tone_event[tone] = '0;
    end
    for (int k = 0; k < w.events; k++) begin
      void'($fgets(text, fd));
      line_number++;
      items = $sscanf(text, "%d %d %d %d %d %d %d %d %d %d", value[0], value[1], value[2], value[3], value[4],
                      value[5], value[6], value[7], area, value[8]);
      if (items != 10 || value[0] < 0 || value[0] >= int'(TONES))
        $fatal(1, "tb_pulse[%s]: line %0d: bad event line", label, line_number);
      entry.tone = TONE_INDEX_BITS'(value[0]);
      entry.trigger_seq = EVENT_SEQ_BITS'(value[1]);
      entry.length = PULSE_COUNT_BITS'(value[2]);
      entry.peak_pos = PULSE_COUNT_BITS'(value[3]);
      entry.truncated = 1'(value[4]);
      entry.flagged = 1'(value[5]);
      entry.retuned = 1'(value[6]);
      entry.peak = PEAK_BITS'(value[7]);
      entry.area = AREA_BITS'(area);
      entry.baseline = BASELINE_BITS'(value[8]);
      tone_event[value[0]] = entry;
      tone_ends[value[0]] = 1'b1;
    end
    for (int k = 0; k < w.accesses; k++) begin
      void'($fgets(text, fd));
      line_number++;
      items = $sscanf(text, "%d %d %d %d %h", window_access[k].rel, value[0], window_access[k].tone,
                      window_access[k].word, window_access[k].value);
      if (items != 5) $fatal(1, "tb_pulse[%s]: line %0d: bad access line", label, line_number);
      window_access[k].write = 1'(value[0]);
    end
  endtask

  task automatic run_window();
    longint cd;

    // Pulses between drains count against the next window
    if (count_triggers != 0 || count_truncated != 0)
      fault($sformatf("counter pulses between drains: %0d %0d", count_triggers, count_truncated));
    @(negedge clk);
    count_triggers = 0;
    count_truncated = 0;
    cd = cycle + PRE_CYCLES;
    busy_start = cd - SOON_LEAD;
    busy_end = cd + READY_REL;

    fork
      drive_window(cd);
      window_accesses(cd);
    join

    if (w.reset_at >= 0) begin
      count_triggers = 0;
      count_truncated = 0;
      return;
    end
    if (count_triggers != w.triggers || count_truncated != w.truncated)
      fault($sformatf("window %0d counted %0d triggers and %0d truncations, expected %0d and %0d", window_number,
                      count_triggers, count_truncated, w.triggers, w.truncated));
    count_triggers = 0;
    count_truncated = 0;
  endtask

  // Run the commands of this build
  task automatic run_script();
    string line;
    string keyword;
    int items;
    int value[8];
    access_t access;
    logic [31:0] word;

    fd = open_vectors($sformatf("tb_pulse[%s]", label), $sformatf("%s/pulse_%0d.txt", vectors, TONES));
    received_fd = $fopen($sformatf("%s/received_%0d.txt", vectors, TONES), "w");
    if (received_fd == 0) $fatal(1, "tb_pulse[%s]: cannot write %s/received_%0d.txt", label, vectors, TONES);
    line_number = 0;
    while (next_command(fd, line, keyword, line_number)) begin
      case (keyword)
        "build": begin
          items = $sscanf(line, "%s %d %d", keyword, value[0], value[1]);
          if (value[0] != int'(TONES)) $fatal(1, "tb_pulse[%s]: vectors are for %0d tones", label, value[0]);
          $display("tb_pulse[%s]: %0d windows from %s", label, value[1], vectors);
        end
        "idle": begin
          items = $sscanf(line, "%s %d", keyword, value[0]);
          repeat (value[0]) next_cycle();
        end
        "read", "write": begin
          items = $sscanf(line, "%s %d %d %h", keyword, access.tone, access.word, word);
          if (items != 4) $fatal(1, "tb_pulse[%s]: line %0d: bad access", label, line_number);
          access.rel = 0;
          access.write = (keyword == "write");
          access.value = word;
          gap_access(access);
        end
        "window": begin
          read_window(line);
          run_window();
          window_number++;
          if (window_number % 100 == 0)
            $display("tb_pulse[%s]: %0d windows, %0d events, %0d accesses, %0d faults", label, window_number,
                     events_checked, accesses_done, faults);
        end
        "end": break;
        default: $fatal(1, "tb_pulse[%s]: line %0d: unknown command %s", label, line_number, keyword);
      endcase
    end
    $fclose(fd);
    $fwrite(received_fd, "end %0d\n", received_count);
    $fclose(received_fd);
    received_fd = 0;
  endtask

  initial begin
    string only;
    label = $sformatf("%0d", TONES);
    rng = SEED;
    faults = 0;
    done = 1'b0;
    cycle = 0;
    edges = 0;
    busy_start = -1;
    busy_end = -1;
    release_pending = 1'b0;
    access_pending = 1'b0;
    window_number = 0;
    received_fd = 0;
    received_count = 0;
    vectors = vector_folder("tb_pulse");

    rst_n = 1'b0;
    drive_idle();
    ctl = '0;
    ctl.cfg = make_cfg(1, 4, 1, 4, 64, 16, 0, 16);

    // Run only the build that +tones names, when it names one
    if ($value$plusargs("tones=%s", only) && only != label) begin
      $display("tb_pulse[%s]: skipped, +tones=%s", label, only);
      done = 1'b1;
    end else begin
      repeat (5) @(negedge clk);
      rst_n = 1'b1;
      repeat (2) next_cycle();

      run_script();
      repeat (STAGE_EVENT + 8) next_cycle();
      if (expected_pulses.size() != 0 || expected_events.size() != 0)
        fault($sformatf("%0d pulse pairs and %0d event pairs never came out", expected_pulses.size(),
                        expected_events.size()));
      if (aborted_due.size() != 0) fault("aborted counts still due at the end");
      if (count_triggers != 0 || count_truncated != 0) fault("counter pulses after the last window");
      $display("tb_pulse[%s]: %0d windows, %0d pulse pairs (%0d pulse records), %0d event pairs, %0d events",
               label, window_number, pulses_checked, pulse_records, event_pairs_checked, events_checked);
      $display("tb_pulse[%s]: %0d aborted counts, %0d region accesses (%0d waited, longest %0d cycles)", label,
               aborted_checked, accesses_done, waited_accesses, worst_access);
      $display("tb_pulse[%s]: %0d resets, %0d faults", label, resets, faults);
      done = 1'b1;
    end
  end

endmodule

module tb_pulse;
  import tbx_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;

  logic clk;
  logic small_done;
  logic product_done;
  int unsigned small_faults;
  int unsigned product_faults;
  int unsigned cycle;

  // Both builds side by side on one clock
  tb_pulse_env #(
      .CFG (CFG_SMALL),
      .SEED(32'h3c6e_f372)
  ) u_small (
      .clk   (clk),
      .done  (small_done),
      .faults(small_faults)
  );

  tb_pulse_env #(
      .CFG (CFG_PRODUCT),
      .SEED(32'ha54f_f53a)
  ) u_product (
      .clk   (clk),
      .done  (product_done),
      .faults(product_faults)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Stop a hung run
  tb_watchdog #(
      .BENCH ("tb_pulse"),
      .CYCLES(WATCHDOG_CYCLES)
  ) u_watchdog (
      .clk   (clk),
      .detail($sformatf(", builds done %b %b, faults %0d %0d", small_done, product_done, small_faults,
                        product_faults)),
      .cycle (cycle)
  );

  initial begin
    $display("tb_pulse: start");
    wait (small_done === 1'b1 && product_done === 1'b1);
    $display("tb_pulse: both builds done after %0d cycles, %0d and %0d faults", cycle, small_faults,
             product_faults);
    if (small_faults != 0 || product_faults != 0) $fatal(1, "tb_pulse: %0d faults", small_faults + product_faults);
    $display("PASS tb_pulse");
    $finish;
  end

endmodule
