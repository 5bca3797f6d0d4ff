// Tracking loop unit testbench

module tb_track_env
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
  localparam int REQUEST_REL = PAIRS + TRACK_LEAD;
  localparam int MAX_LATENCY = 20;
  localparam int ACCESS_LIMIT = 4;
  localparam int ACCESS_TIMEOUT = 3 * TONES / 2 + 64;
  localparam int SOON_LEAD = 4;
  localparam int PASS_ANSWER = 2;
  localparam int STAGE_PULSE = STAGE_MEASURE + PULSE_LEAD;
  localparam int PRE_CYCLES = 16;
  localparam int END_CYCLES = 6;
  localparam int MAX_ACCESSES = 8;
  localparam int MISMATCH_PRINTS = 30;

  // Successive finishes are at least N_MIN channel samples apart, so drains are too
  localparam longint DRAIN_SPACING = 2 * N_MIN;

  typedef struct {
    longint      in_cycle;
    int          window;
    int          pair;
    track_pair_t value;
  } expected_pair_t;

  typedef struct {
    track_win_t  win;
    int          lead;
    int          reset_at;
    int          reset_length;
    track_mode_e mode;
    track_cfg_t  cfg;
    track_mode_e junk_mode;
    track_cfg_t  junk_cfg;
    logic        hold_drain;
    logic        hold_mid;
    logic        hold_request;
    logic        hold_after;
    int          cancel_rel;
    logic        deferred;
    track_win_t  deferred_win;
    logic        request;
    int          outliers;
    int          reacquires;
    int          bound_hits;
    int          accesses;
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
  track_pair_t out;
  pulse_in_t pulse_in;
  pulse_bits_t pulse_bits;
  track_discard_t discard;
  track_ctl_t ctl;
  track_status_t status;

  tbx_track #(
      .CFG(CFG)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .drain     (drain),
      .drain_soon(drain_soon),
      .out       (out),
      .pulse_in  (pulse_in),
      .pulse_bits(pulse_bits),
      .discard   (discard),
      .ctl       (ctl),
      .status    (status)
  );

  string label;
  string vectors;
  int fd;
  int line_number;
  logic [31:0] rng;

  // The window being driven
  window_t w;
  logic signed [ACC_BITS-1:0] tone_i[TONES];
  logic signed [ACC_BITS-1:0] tone_q[TONES];
  logic tone_sat[TONES];
  int tone_offset[TONES];
  logic tone_retune[TONES];
  int tone_decided[TONES];
  logic tone_pulse[TONES];
  int tone_measure[TONES];
  access_t window_access[MAX_ACCESSES];

  // Expectations that the checker consumes by cycle
  expected_pair_t expected_pairs[$];
  bit request_due[longint];
  int pass_due[longint];
  pulse_in_t measure_due[longint];

  // Progress
  longint cycle;
  longint edges;
  int latency;
  longint last_drain;
  longint busy_start;
  longint busy_end;
  bit release_pending;
  bit access_pending;
  int reset_edges;
  int window_number;
  int count_outliers;
  int count_reacquires;
  int count_bound_hits;
  int pairs_checked;
  int measures_checked;
  int pulses_sent;
  int requests_seen;
  int passes_checked;
  int accesses_done;
  int discards_sent;
  int cancels_sent;
  int status_checks;
  int resets;
  int worst_access;

  function automatic void fault(string message);
    faults++;
    if (faults <= MISMATCH_PRINTS) $display("ERROR tb_track[%s]: cycle %0d: %s", label, cycle, message);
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

  function automatic pulse_bits_t junk_pulse_bits();
    junk_pulse_bits = pulse_bits_t'($bits(pulse_bits_t)'(next_random()));
    junk_pulse_bits.valid = 1'b0;
  endfunction

  function automatic track_discard_t junk_discard();
    junk_discard = track_discard_t'($bits(track_discard_t)'(next_random()));
    junk_discard.valid = 1'b0;
  endfunction

  function automatic string describe(track_result_t result);
    return $sformatf("i %0d q %0d sat %b offset %0d retune %b pulse %b", $signed(result.acc.i),
                     $signed(result.acc.q), result.acc.sat, result.offset, result.retune, result.pulse);
  endfunction

  function automatic track_cfg_t make_cfg(int scale, int gain, int bound, int limit, int runs, int step,
                                          int hysteresis);
    make_cfg.scale = 5'(scale);
    make_cfg.gain = 4'(gain);
    make_cfg.bound = TRACK_BOUND_BITS'(bound);
    make_cfg.outlier_limit = 16'(limit);
    make_cfg.outlier_runs = 8'(runs);
    make_cfg.step = 8'(step);
    make_cfg.hysteresis = 8'(hysteresis);
  endfunction

  function automatic track_win_t make_win(int track_on, int count, int land, int clear, int after_land,
                                          int flags);
    make_win.tag.track = 1'(track_on);
    make_win.tag.count = TRACK_COUNT_BITS'(count);
    make_win.tag.land = 1'(land);
    make_win.tag.clear = 1'(clear);
    make_win.after_land = 1'(after_land);
    make_win.win_flags = 3'(flags);
  endfunction

  // Check every output in every cycle
  task automatic check_cycle();
    expected_pair_t head;
    longint now = cycle;

    if (rst_n !== 1'b1) begin
      reset_edges++;
      expected_pairs.delete();
      request_due.delete();
      pass_due.delete();
      measure_due.delete();
      count_outliers = 0;
      count_reacquires = 0;
      count_bound_hits = 0;
      if (reset_edges > 1) begin
        if (out.valid !== 1'b0) fault($sformatf("out.valid %b in reset", out.valid));
        if (pulse_in.valid !== 1'b0) fault($sformatf("pulse_in.valid %b in reset", pulse_in.valid));
        if (status.request !== 1'b0) fault($sformatf("request %b in reset", status.request));
        if (status.region_done !== 1'b0) fault($sformatf("region_done %b in reset", status.region_done));
      end
      return;
    end
    reset_edges = 0;

    // Check output pairs at c_d + k + L
    if ($isunknown(out.valid)) fault("out.valid unknown");
    if (out.valid === 1'b1) begin
      if (expected_pairs.size() == 0) begin
        fault("output pair with none expected");
      end else begin
        head = expected_pairs.pop_front();
        if (latency < 0) begin
          latency = int'(now - head.in_cycle);
          $display("tb_track[%s]: latency L = %0d cycles", label, latency);
          if (latency != int'(LAT_TRACK)) fault($sformatf("latency %0d, the package gives %0d", latency, LAT_TRACK));
        end
        if (now != head.in_cycle + latency)
          fault($sformatf("window %0d pair %0d out %0d cycles after its drain cycle, L is %0d", head.window,
                          head.pair, now - head.in_cycle, latency));
        if ($isunknown(out)) fault($sformatf("window %0d pair %0d has unknown bits: %h", head.window, head.pair, out));
        else if (out !== head.value) begin
          fault($sformatf("window %0d pair %0d (tones %0d and %0d) first %b last %b, expected %b %b", head.window,
                          head.pair, 2 * head.pair, 2 * head.pair + 1, out.first, out.last, head.value.first,
                          head.value.last));
          if (out.low !== head.value.low)
            $display("    tone %0d: seen     %s\n             expected %s", 2 * head.pair, describe(out.low),
                     describe(head.value.low));
          if (out.high !== head.value.high)
            $display("    tone %0d: seen     %s\n             expected %s", 2 * head.pair + 1, describe(out.high),
                     describe(head.value.high));
        end else begin
          pairs_checked++;
        end
      end
    end
    while (expected_pairs.size() > 0 && ((latency >= 0 && expected_pairs[0].in_cycle + latency < now) ||
                                         expected_pairs[0].in_cycle + MAX_LATENCY < now)) begin
      head = expected_pairs.pop_front();
      fault($sformatf("window %0d pair %0d never came out", head.window, head.pair));
    end

    // Check the measurement handed to capture in stage 8 of each pair
    if ($isunknown(pulse_in.valid)) fault("pulse_in.valid unknown");
    if (measure_due.exists(now)) begin
      if ($isunknown(pulse_in)) begin
        fault($sformatf("measurement has unknown bits: %h", pulse_in));
      end else if (pulse_in !== measure_due[now]) begin
        fault($sformatf("measurement valid %b m %0d %0d retune %b %b, expected m %0d %0d retune %b %b",
                        pulse_in.valid, $signed(pulse_in.low.meas), $signed(pulse_in.high.meas),
                        pulse_in.low.retune, pulse_in.high.retune, $signed(measure_due[now].low.meas),
                        $signed(measure_due[now].high.meas), measure_due[now].low.retune,
                        measure_due[now].high.retune));
      end else begin
        measures_checked++;
      end
      measure_due.delete(now);
    end else if (pulse_in.valid === 1'b1) begin
      fault("measurement with no pair in stage 8");
    end

    // Check the request in cycle t_r only
    if ($isunknown(status.request)) fault("request unknown");
    if (status.request === 1'b1) begin
      if (request_due.exists(now)) requests_seen++;
      else fault("request with no pass due");
    end else if (request_due.exists(now)) begin
      fault("no request at t_r");
    end
    if (request_due.exists(now)) request_due.delete(now);

    // Check decided offsets two cycles after the ask
    if (pass_due.exists(now)) begin
      if ($isunknown(status.pass_offset)) fault("pass_offset unknown");
      else if (int'(status.pass_offset) != pass_due[now])
        fault($sformatf("pass_offset %0d, expected %0d", status.pass_offset, pass_due[now]));
      else passes_checked++;
      pass_due.delete(now);
    end

    // Check that the region answers only an access
    if ($isunknown(status.region_done)) fault("region_done unknown");
    if (status.region_done === 1'b1 && !access_pending) fault("region_done with no access");

    // Sum the counter pulses
    if ($isunknown({status.outliers, status.reacquires, status.bound_hits})) begin
      fault("counter pulses unknown");
    end else begin
      if (status.outliers > 2 || status.reacquires > 2 || status.bound_hits > 2)
        fault($sformatf("counter pulses %0d %0d %0d exceed two", status.outliers, status.reacquires,
                        status.bound_hits));
      count_outliers += int'(status.outliers);
      count_reacquires += int'(status.reacquires);
      count_bound_hits += int'(status.bound_hits);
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
    pulse_bits = junk_pulse_bits();
    discard = junk_discard();
    ctl.cancel = 1'b0;
    ctl.pass_read = 1'b0;
    ctl.pass_tone = TONE_INDEX_BITS'(next_random());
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
      if (answered <= busy_end || answered > busy_end + ACCESS_LIMIT)
        fault($sformatf("%s made %0d cycles into a busy span of %0d cycles answered %0d cycles after it ends",
                        what, issued - busy_start, busy_end - busy_start + 1, answered - busy_end));
    end else begin
      if (answered - issued > ACCESS_LIMIT)
        fault($sformatf("%s answered after %0d cycles with the region free", what, answered - issued));
      if (in_window && answered >= busy_start && answered <= busy_end)
        fault($sformatf("%s answered inside the busy span", what));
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
    int busy_rel = REQUEST_REL + (w.request ? int'(TONES) : 0);
    int end_rel = busy_rel + END_CYCLES;
    track_pair_t pair;
    expected_pair_t entry;
    pulse_in_t measure;

    for (int rel = -PRE_CYCLES; rel <= end_rel; rel++) begin
      if (rel > -PRE_CYCLES) @(negedge clk);
      apply_release();

      // Reset in the middle of the drain
      if (w.reset_at >= 0 && rel == w.reset_at) begin
        drive_idle();
        rst_n = 1'b0;
        resets++;
        $display("tb_track[%s]: reset in pair %0d of window %0d for %0d cycles", label, rel, window_number,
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
        drain.valid = 1'b1;
        drain.first = (rel == 0);
        drain.last = (rel == int'(PAIRS) - 1);
        drain.win = w.win;
        drain.low = '{sat: tone_sat[2*rel], q: tone_q[2*rel], i: tone_i[2*rel]};
        drain.high = '{sat: tone_sat[2*rel+1], q: tone_q[2*rel+1], i: tone_i[2*rel+1]};
        pair.valid = 1'b1;
        pair.first = drain.first;
        pair.last = drain.last;
        pair.low = '{
            pulse: tone_pulse[2*rel],
            retune: tone_retune[2*rel],
            offset: RECORD_OFFSET_BITS'(tone_offset[2*rel]),
            acc: drain.low
        };
        pair.high = '{
            pulse: tone_pulse[2*rel+1],
            retune: tone_retune[2*rel+1],
            offset: RECORD_OFFSET_BITS'(tone_offset[2*rel+1]),
            acc: drain.high
        };
        entry = '{in_cycle: cycle, window: window_number, pair: rel, value: pair};
        expected_pairs.push_back(entry);
        measure.valid = 1'b1;
        measure.low = '{retune: tone_retune[2*rel], meas: MEASURE_BITS'(tone_measure[2*rel])};
        measure.high = '{retune: tone_retune[2*rel+1], meas: MEASURE_BITS'(tone_measure[2*rel+1])};
        measure_due[cycle+STAGE_MEASURE] = measure;
      end else begin
        drain = junk_drain();
      end

      // Give the pulse bits of each pair in its stage 10
      if (rel >= STAGE_PULSE && rel < STAGE_PULSE + int'(PAIRS)) begin
        pulse_bits.valid = 1'b1;
        pulse_bits.low = tone_pulse[2*(rel-STAGE_PULSE)];
        pulse_bits.high = tone_pulse[2*(rel-STAGE_PULSE)+1];
        pulses_sent += int'(pulse_bits.low) + int'(pulse_bits.high);
      end else begin
        pulse_bits = junk_pulse_bits();
      end

      // Drive the settings in force in cycle c_d, others around it
      if (rel >= -w.lead && rel <= 0) begin
        ctl.mode = w.mode;
        ctl.cfg = w.cfg;
      end else if (rel > 0) begin
        ctl.mode = w.junk_mode;
        ctl.cfg = w.junk_cfg;
      end
      if (rel <= 0) ctl.hold = w.hold_drain;
      else if (rel < REQUEST_REL) ctl.hold = w.hold_mid;
      else if (rel == REQUEST_REL) ctl.hold = w.hold_request;
      else ctl.hold = w.hold_after;
      ctl.cancel = (rel == w.cancel_rel);
      if (rel == w.cancel_rel) cancels_sent++;

      if (w.deferred && rel == REQUEST_REL + 1) begin
        discard.valid = 1'b1;
        discard.win = w.deferred_win;
        discards_sent++;
      end else begin
        discard = junk_discard();
      end

      // The pass reads every tone's decided offset, and stops reading at a cancel
      if (w.request && rel > REQUEST_REL && rel <= REQUEST_REL + int'(TONES) &&
          (w.cancel_rel < REQUEST_REL || rel <= w.cancel_rel - PASS_ANSWER)) begin
        ctl.pass_read = 1'b1;
        ctl.pass_tone = TONE_INDEX_BITS'(rel - REQUEST_REL - 1);
        pass_due[cycle+PASS_ANSWER] = tone_decided[rel-REQUEST_REL-1];
      end else begin
        ctl.pass_read = 1'b0;
        ctl.pass_tone = TONE_INDEX_BITS'(next_random());
      end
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

    items = $sscanf(line, "%s %d %d %d %d %d %d %d %d %d", keyword, value[0], value[1], value[2], value[3],
                    value[4], value[5], value[6], value[7], value[8]);
    if (items != 10) $fatal(1, "tb_track[%s]: line %0d: bad window line", label, line_number);
    w.win = make_win(value[0], value[1], value[2], value[3], value[4], value[5]);
    w.lead = value[6];
    w.reset_at = value[7];
    w.reset_length = value[8];

    void'($fgets(text, fd));
    line_number++;
    items = $sscanf(text, "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d", keyword, value[0], value[1],
                    value[2], value[3], value[4], value[5], value[6], value[7], value[8], value[9], value[10],
                    value[11], value[12], value[13], value[14], value[15]);
    if (items != 17 || keyword != "settings") $fatal(1, "tb_track[%s]: line %0d: bad settings", label, line_number);
    w.mode = track_mode_e'(value[0]);
    w.cfg = make_cfg(value[1], value[2], value[3], value[4], value[5], value[6], value[7]);
    w.junk_mode = track_mode_e'(value[8]);
    w.junk_cfg = make_cfg(value[9], value[10], value[11], value[12], value[13], value[14], value[15]);

    void'($fgets(text, fd));
    line_number++;
    items = $sscanf(text, "%s %d %d %d %d %d %d %d %d %d %d %d %d", keyword, value[0], value[1], value[2],
                    value[3], value[4], value[5], value[6], value[7], value[8], value[9], value[10], value[11]);
    if (items != 13 || keyword != "timeline") $fatal(1, "tb_track[%s]: line %0d: bad timeline", label, line_number);
    w.hold_drain = 1'(value[0]);
    w.hold_mid = 1'(value[1]);
    w.hold_request = 1'(value[2]);
    w.hold_after = 1'(value[3]);
    w.cancel_rel = value[4];
    w.deferred = 1'(value[5]);
    w.deferred_win = make_win(value[6], value[7], value[8], value[9], value[10], value[11]);

    void'($fgets(text, fd));
    line_number++;
    items = $sscanf(text, "%s %d %d %d %d %d", keyword, value[0], value[1], value[2], value[3], value[4]);
    if (items != 6 || keyword != "expect") $fatal(1, "tb_track[%s]: line %0d: bad expect line", label, line_number);
    w.request = 1'(value[0]);
    w.outliers = value[1];
    w.reacquires = value[2];
    w.bound_hits = value[3];
    w.accesses = value[4];
    if (w.accesses > MAX_ACCESSES) $fatal(1, "tb_track[%s]: line %0d: too many accesses", label, line_number);

    for (int tone = 0; tone < int'(TONES); tone++) begin
      void'($fgets(text, fd));
      line_number++;
      items = $sscanf(text, "%d %d %d %d %d %d %d %d", value[0], value[1], value[2], value[3], value[4], value[5],
                      value[6], value[7]);
      if (items != 8) $fatal(1, "tb_track[%s]: line %0d: bad tone line", label, line_number);
      tone_i[tone] = value[0];
      tone_q[tone] = value[1];
      tone_sat[tone] = 1'(value[2]);
      tone_offset[tone] = value[3];
      tone_retune[tone] = 1'(value[4]);
      tone_decided[tone] = value[5];
      tone_pulse[tone] = 1'(value[6]);
      tone_measure[tone] = value[7];
    end
    for (int k = 0; k < w.accesses; k++) begin
      void'($fgets(text, fd));
      line_number++;
      items = $sscanf(text, "%d %d %d %d %h", window_access[k].rel, value[0], window_access[k].tone,
                      window_access[k].word, window_access[k].value);
      if (items != 5) $fatal(1, "tb_track[%s]: line %0d: bad access line", label, line_number);
      window_access[k].write = 1'(value[0]);
    end
  endtask

  task automatic run_window();
    longint cd;
    int busy_rel;

    // Pulses between drains count against the next window
    if (count_outliers != 0 || count_reacquires != 0 || count_bound_hits != 0)
      fault($sformatf("counter pulses between drains: %0d %0d %0d", count_outliers, count_reacquires,
                      count_bound_hits));
    while (last_drain >= 0 && cycle + PRE_CYCLES < last_drain + DRAIN_SPACING) next_cycle();
    @(negedge clk);
    count_outliers = 0;
    count_reacquires = 0;
    count_bound_hits = 0;
    cd = cycle + PRE_CYCLES;
    last_drain = cd;
    busy_rel = REQUEST_REL + (w.request ? int'(TONES) : 0);
    busy_start = cd - SOON_LEAD;
    busy_end = cd + busy_rel;
    if (w.request && w.reset_at < 0) request_due[cd+REQUEST_REL] = 1'b1;

    fork
      drive_window(cd);
      window_accesses(cd);
    join

    if (w.reset_at >= 0) begin
      count_outliers = 0;
      count_reacquires = 0;
      count_bound_hits = 0;
      return;
    end
    if (count_outliers != w.outliers || count_reacquires != w.reacquires || count_bound_hits != w.bound_hits)
      fault($sformatf("window %0d counted %0d outliers, %0d re-acquisitions, %0d bound hits, expected %0d %0d %0d",
                      window_number, count_outliers, count_reacquires, count_bound_hits, w.outliers,
                      w.reacquires, w.bound_hits));
    count_outliers = 0;
    count_reacquires = 0;
    count_bound_hits = 0;
  endtask

  // Run the commands of this build
  task automatic run_script();
    string line;
    string keyword;
    int items;
    int value[8];
    access_t access;
    logic [31:0] word;

    fd = open_vectors($sformatf("tb_track[%s]", label), $sformatf("%s/track_%0d.txt", vectors, TONES));
    line_number = 0;
    while (next_command(fd, line, keyword, line_number)) begin
      case (keyword)
        "build": begin
          items = $sscanf(line, "%s %d %d", keyword, value[0], value[1]);
          if (value[0] != int'(TONES)) $fatal(1, "tb_track[%s]: vectors are for %0d tones", label, value[0]);
          $display("tb_track[%s]: %0d windows from %s", label, value[1], vectors);
        end
        "idle": begin
          items = $sscanf(line, "%s %d", keyword, value[0]);
          repeat (value[0]) next_cycle();
        end
        "hold": begin
          items = $sscanf(line, "%s %d", keyword, value[0]);
          next_cycle();
          ctl.hold = 1'(value[0]);
        end
        "cancel": begin
          next_cycle();
          ctl.cancel = 1'b1;
          cancels_sent++;
        end
        "read", "write": begin
          items = $sscanf(line, "%s %d %d %h", keyword, access.tone, access.word, word);
          if (items != 4) $fatal(1, "tb_track[%s]: line %0d: bad access", label, line_number);
          access.rel = 0;
          access.write = (keyword == "write");
          access.value = word;
          gap_access(access);
        end
        "status": begin
          items = $sscanf(line, "%s %d", keyword, value[0]);
          next_cycle();
          @(posedge clk);
          if ($isunknown({status.in_flight, status.lockout})) fault("in_flight or lockout unknown");
          else if (status.in_flight !== 1'(value[0]))
            fault($sformatf("in_flight %b, expected %0d (line %0d)", status.in_flight, value[0], line_number));
          status_checks++;
        end
        "discard": begin
          items = $sscanf(line, "%s %d %d %d %d %d %d", keyword, value[0], value[1], value[2], value[3], value[4],
                          value[5]);
          next_cycle();
          discard.valid = 1'b1;
          discard.win = make_win(value[0], value[1], value[2], value[3], value[4], value[5]);
          discards_sent++;
        end
        "window": begin
          read_window(line);
          run_window();
          window_number++;
          if (window_number % 16 == 0)
            $display("tb_track[%s]: %0d windows, %0d pairs, %0d accesses, %0d faults", label, window_number,
                     pairs_checked, accesses_done, faults);
        end
        "end": break;
        default: $fatal(1, "tb_track[%s]: line %0d: unknown command %s", label, line_number, keyword);
      endcase
    end
    $fclose(fd);
  endtask

  initial begin
    label = $sformatf("%0d", TONES);
    rng = SEED;
    faults = 0;
    done = 1'b0;
    cycle = 0;
    edges = 0;
    latency = -1;
    last_drain = -1;
    busy_start = -1;
    busy_end = -1;
    release_pending = 1'b0;
    access_pending = 1'b0;
    window_number = 0;
    vectors = vector_folder("tb_track");

    rst_n = 1'b0;
    drain = junk_drain();
    drain_soon = 1'b0;
    pulse_bits = junk_pulse_bits();
    discard = junk_discard();
    ctl = '0;
    ctl.mode = TRACK_OFF;
    ctl.cfg = make_cfg(0, 2, 8, 1024, 8, 1, 32);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) next_cycle();

    run_script();
    repeat (MAX_LATENCY + 8) next_cycle();
    if (expected_pairs.size() != 0) fault($sformatf("%0d pairs never came out", expected_pairs.size()));
    if (request_due.size() != 0 || pass_due.size() != 0) fault("requests or pass answers still due at the end");
    if (measure_due.size() != 0) fault($sformatf("%0d measurements never came", measure_due.size()));
    if (count_outliers != 0 || count_reacquires != 0 || count_bound_hits != 0)
      fault("counter pulses after the last window");
    $display("tb_track[%s]: %0d windows, %0d pairs, %0d requests, %0d pass answers", label, window_number,
             pairs_checked, requests_seen, passes_checked);
    $display("tb_track[%s]: %0d region accesses (longest %0d cycles), %0d discards, %0d cancels, %0d status checks",
             label, accesses_done, worst_access, discards_sent, cancels_sent, status_checks);
    $display("tb_track[%s]: %0d measurements, %0d pulse records", label, measures_checked, pulses_sent);
    $display("tb_track[%s]: %0d resets, L = %0d, %0d faults", label, resets, latency, faults);
    done = 1'b1;
  end

endmodule

module tb_track;
  import tbx_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 1_500_000;

  logic clk;
  logic small_done;
  logic product_done;
  int unsigned small_faults;
  int unsigned product_faults;
  int unsigned cycle;

  // Both builds side by side on one clock
  tb_track_env #(
      .CFG (CFG_SMALL),
      .SEED(32'h7f4a_7c15)
  ) u_small (
      .clk   (clk),
      .done  (small_done),
      .faults(small_faults)
  );

  tb_track_env #(
      .CFG (CFG_PRODUCT),
      .SEED(32'h2545_f491)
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
      .BENCH ("tb_track"),
      .CYCLES(WATCHDOG_CYCLES)
  ) u_watchdog (
      .clk   (clk),
      .detail($sformatf(", builds done %b %b, faults %0d %0d", small_done, product_done, small_faults,
                        product_faults)),
      .cycle (cycle)
  );

  initial begin
    $display("tb_track: start");
    wait (small_done === 1'b1 && product_done === 1'b1);
    $display("tb_track: both builds done after %0d cycles, %0d and %0d faults", cycle, small_faults,
             product_faults);
    if (small_faults != 0 || product_faults != 0) $fatal(1, "tb_track: %0d faults", small_faults + product_faults);
    $display("PASS tb_track");
    $finish;
  end

endmodule
