// Demodulator unit testbench

module tb_demod #(
    parameter int unsigned TRACK_LATENCY = tbx_pkg::LAT_TRACK
);
  import tbx_pkg::*;
  import tb_unit_pkg::*;

  localparam cfg_t CFG = CFG_BUILD;
  localparam int unsigned TONES = CFG.tones;
  localparam int unsigned PAIRS = TONES / 2;
  localparam int unsigned MAX_WINDOWS = 64;
  localparam int unsigned MAX_POLICIES = 64;
  localparam int unsigned MAX_DISCARDS = 64;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned START_LIMIT = 8;
  localparam int unsigned PROGRESS_INDICES = 8192;

  // Drain timing, from the announcement and from the first pair
  localparam int unsigned SOON_LEAD = 4;
  localparam int unsigned SOON_INDEX = FLAG_REACH_AFTER - SOON_LEAD / 2;
  localparam int unsigned READY_CYCLE = PAIRS + TRACK_LEAD;

  typedef enum int {
    POLICY_TAKE     = 0,
    POLICY_SKIP     = 1,
    POLICY_COINCIDE = 2
  } policy_e;

  typedef struct packed {
    ref_sign_t [TONES-1:0] sign;
    sideband_t             sideband;
  } refs_t;

  logic                      clk;
  // The assertions sample the reset that the flops take asynchronously
  /* verilator lint_off SYNCASYNCNET */
  logic                      rst_n;
  /* verilator lint_on SYNCASYNCNET */
  tick_t                     tick;
  refs_t                     refs;
  anly_out_t                 anly;
  desc_push_t                desc_push;
  time_flush_t               flush;
  logic                      discard_next;
  logic                      drain_soon;
  drain_pair_t               drain;
  frame_hdr_t                drain_hdr;
  track_pair_t               track_in;
  track_discard_t            discard;
  logic                      frame_ready;
  frame_hdr_t                frame_hdr;
  logic                      frame_take;
  rec_t                      rec;
  logic                      drop_event;
  logic                      abort_event;
  logic                      saturated_event;

  // Expected results, by completed window
  frame_hdr_t                exp_hdr         [        MAX_WINDOWS];
  bit                        exp_kept        [        MAX_WINDOWS];
  longint                    exp_finish      [        MAX_WINDOWS];
  track_tag_t                exp_tag         [        MAX_WINDOWS];
  logic                      exp_after_land  [        MAX_WINDOWS];
  logic       [ACC_BITS-1:0] exp_i           [MAX_WINDOWS * TONES];
  logic       [ACC_BITS-1:0] exp_q           [MAX_WINDOWS * TONES];
  logic       [         7:0] exp_flags       [MAX_WINDOWS * TONES];
  int                        frame_window    [        MAX_WINDOWS];
  policy_e                   policy_kind     [      MAX_POLICIES];
  int                        policy_delay    [      MAX_POLICIES];
  track_tag_t                discard_tag     [      MAX_DISCARDS];
  longint                    discard_index   [      MAX_DISCARDS];
  int                        discard_position[      MAX_DISCARDS];
  int                        discard_prior   [      MAX_DISCARDS];
  int                        exp_runs;
  int                        exp_policies;
  int                        exp_frames;
  int                        exp_drops;
  int                        exp_aborts;
  int                        exp_saturated;
  int                        exp_windows;
  int                        exp_discards;

  // Progress
  longint                    cycle;
  int                        frames_taken;
  int                        frames_done;
  int                        drops_seen;
  int                        aborts_seen;
  int                        saturated_seen;
  int                        tone_seen;
  longint                    take_cycle;
  bit                        stimulus_done;
  bit                        takes_done;
  string                     vectors;

  // First cycle of every index driven so far, and whether it was one cycle long
  longint                    index_first     [$];
  bit                        index_short     [$];

  // Drain, offer and discard checks
  longint                    soon_cycles     [$];
  longint                    drain_first     [        MAX_WINDOWS];
  longint                    ready_due;
  longint                    last_discard;
  int                        drains_done;
  int                        drain_pair;
  int                        discards_seen;
  bit                        ready_before;
  longint                    posedges;
  int                        hdr_window;
  int                        wait_window;
  int                        drain_hdr_checks;
  int                        frame_hdr_checks;

  // Pass-through in place of the loop
  track_pair_t               loop_pipe       [TRACK_LATENCY];
  int                        loop_window;
  int                        loop_pair;

  tbx_demod #(
      .CFG          (CFG),
      .refs_t       (refs_t),
      .req_t        (anly_out_t),
      .rsp_t        (rec_t),
      .TRACK_LATENCY(TRACK_LATENCY)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .tick           (tick),
      .refs           (refs),
      .anly           (anly),
      .desc_push      (desc_push),
      .flush          (flush),
      .drain_soon     (drain_soon),
      .drain          (drain),
      .drain_hdr      (drain_hdr),
      .track_in       (track_in),
      .discard        (discard),
      .frame_ready    (frame_ready),
      .frame_hdr      (frame_hdr),
      .frame_take     (frame_take),
      .rec            (rec),
      .drop_event     (drop_event),
      .abort_event    (abort_event),
      .saturated_event(saturated_event)
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
    end
  end

  tb_watchdog #(
      .BENCH ("tb_demod"),
      .CYCLES(WATCHDOG_CYCLES)
  ) u_watchdog (
      .clk   (clk),
      .detail($sformatf(", %0d of %0d frames seen", frames_done, exp_frames)),
      .cycle ()
  );

  // Load the expected windows, discards, take policies and counts
  task automatic load_vectors();
    int fd;
    int items;
    int policy;
    logic [SEQ_BITS-1:0] seq;
    logic [EPOCH_BITS-1:0] epoch;
    logic [TIME_BITS-1:0] timestamp;
    logic [WINDOW_BITS-1:0] n;
    logic [7:0] win_flags;
    logic [SWEEP_BITS-1:0] sweep;
    logic first;
    logic format;
    logic kept;
    logic [31:0] finish;
    logic [6:0] tag;
    logic after_land;
    logic [2:0] capture;
    logic [31:0] index;
    logic [7:0] position;
    logic [7:0] prior;

    fd = open_vectors("tb_demod", {vectors, "/counts.txt"});
    items = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d",
        exp_runs,
        exp_policies,
        exp_frames,
        exp_drops,
        exp_aborts,
        exp_saturated,
        exp_windows,
        exp_discards
    );
    if (items != 8) $fatal(1, "tb_demod: bad counts.txt");
    $fclose(fd);
    if (exp_windows > MAX_WINDOWS || exp_policies > MAX_POLICIES || exp_discards > MAX_DISCARDS)
    begin
      $fatal(1, "tb_demod: %0d windows, %0d policies and %0d discards exceed the testbench arrays",
             exp_windows, exp_policies, exp_discards);
    end

    fd = open_vectors("tb_demod", {vectors, "/takes.txt"});
    for (int k = 0; k < exp_policies; k++) begin
      items = $fscanf(fd, "%d %d", policy, policy_delay[k]);
      if (items != 2) $fatal(1, "tb_demod: bad takes.txt line %0d", k);
      policy_kind[k] = policy_e'(policy);
    end
    $fclose(fd);

    fd = open_vectors("tb_demod", {vectors, "/windows.txt"});
    begin
      int frames = 0;
      for (int w = 0; w < exp_windows; w++) begin
        items = $fscanf(fd, "%h %h %h %h %h %h %h %h %h %h %h %h %h", seq, epoch, timestamp, n,
                        win_flags, sweep, first, format, kept, finish, tag, after_land, capture);
        if (items != 13) $fatal(1, "tb_demod: bad header of expected window %0d", w);
        exp_hdr[w] = '{
            seq: seq,
            epoch: epoch,
            timestamp: timestamp,
            n: n,
            win_flags: win_flags,
            sweep: sweep,
            first: first,
            format: format,
            capture: capture_tag_t'(capture)
        };
        exp_kept[w]       = kept;
        exp_finish[w]     = longint'(finish);
        exp_tag[w]        = track_tag_t'(tag);
        exp_after_land[w] = after_land;
        if (kept) begin
          frame_window[frames] = w;
          frames++;
        end
        for (int t = 0; t < TONES; t++) begin
          items =
              $fscanf(fd, "%h %h %h", exp_i[w*TONES+t], exp_q[w*TONES+t], exp_flags[w*TONES+t]);
          if (items != 3) $fatal(1, "tb_demod: bad tone %0d of expected window %0d", t, w);
        end
      end
      if (frames != exp_frames) begin
        $fatal(1, "tb_demod: %0d windows taken in windows.txt, counts.txt says %0d", frames,
               exp_frames);
      end
    end
    $fclose(fd);

    fd = open_vectors("tb_demod", {vectors, "/discards.txt"});
    for (int d = 0; d < exp_discards; d++) begin
      items = $fscanf(fd, "%h %h %h %h", tag, index, position, prior);
      if (items != 4) $fatal(1, "tb_demod: bad discards.txt line %0d", d);
      discard_tag[d]      = track_tag_t'(tag);
      discard_index[d]    = longint'(index);
      discard_position[d] = int'(position);
      discard_prior[d]    = int'(prior);
    end
    $fclose(fd);
    $display("tb_demod: %0d stimulus lines, %0d windows, %0d frames, %0d drops, %0d aborts expected",
             exp_runs, exp_windows, exp_frames, exp_drops, exp_aborts);
  endtask

  // Present one channel sample for its two cycles, or for one when it is short
  // A counter load is raised in the last cycle, and the discard follows in the first cycle of
  // the next channel sample, as the time base drives them.
  task automatic drive_index(input logic parity, input sideband_t sideband, input logic ovr,
                             input logic [2:0] control, input chan_word_t chan,
                             input logic [2*TONES-1:0] signs, input logic push,
                             input logic push_phase, input desc_t desc);
    int phases;
    phases = control[2] ? 1 : 2;
    for (int phase = 0; phase < phases; phase++) begin
      @(negedge clk);
      if (phase == 0) begin
        index_first.push_back(cycle);
        index_short.push_back(control[2]);
      end
      tick.count     = tick.count + TIME_BITS'(SAMPLES_PER_CYCLE);
      tick.cs_first  = (phase == 0);
      tick.parity    = parity;
      refs.sideband  = sideband;
      refs.sign      = signs;
      anly.chan      = chan;
      anly.ovr       = ovr;
      desc_push.push = push && (phase == int'(push_phase));
      desc_push.desc = desc;
      flush.load     = control[0] && (phase == phases - 1);
      flush.discard  = discard_next && (phase == 0);
      flush.hold     = control[1];
    end
    discard_next = control[0];
  endtask

  // Stimulus
  initial begin
    int fd;
    int items;
    int count;
    int lines;
    longint index;
    logic [3:0] sideband;
    logic ovr;
    logic [2:0] control;
    logic push;
    logic push_phase;
    logic [EPOCH_BITS-1:0] epoch;
    logic [WINDOW_BITS-1:0] n;
    logic [TIME_BITS-1:0] timestamp;
    logic [SWEEP_BITS-1:0] sweep;
    logic first;
    logic [6:0] tag;
    logic [2:0] capture;
    desc_t desc;
    logic [CHANNELS*32-1:0] chan;
    logic [2*TONES-1:0] signs;

    vectors = vector_folder("tb_demod");
    load_vectors();

    rst_n         = 1'b0;
    frame_take    = 1'b0;
    tick          = '0;
    tick.count    = '0 - TIME_BITS'(SAMPLES_PER_CYCLE);
    refs          = '0;
    anly          = '0;
    desc_push     = '0;
    flush         = '0;
    discard_next  = 1'b0;
    stimulus_done = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    fd = open_vectors("tb_demod", {vectors, "/stim.txt"});
    index = 0;
    lines = 0;
    forever begin
      items = $fscanf(
          fd,
          "%d %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          count,
          sideband,
          ovr,
          control,
          push,
          push_phase,
          epoch,
          n,
          timestamp,
          sweep,
          first,
          tag,
          capture,
          chan,
          signs
      );
      if (items != 15) break;
      desc = '{
          epoch: epoch,
          n: n,
          timestamp: timestamp,
          sweep: sweep,
          first: first,
          tag: track_tag_t'(tag),
          capture: capture_tag_t'(capture)
      };
      for (int k = 0; k < count; k++) begin
        if (index % longint'(PROGRESS_INDICES) == 0) begin
          $display("tb_demod: index %0d, cycle %0d, %0d frames checked, %0d drops, %0d aborts",
                   index, cycle, frames_done, drops_seen, aborts_seen);
        end
        drive_index(index[0], sideband_t'(sideband), ovr, control, chan_word_t'(chan), signs,
                    push && (k == 0), push_phase, desc);
        index++;
      end
      lines++;
    end
    $fclose(fd);
    if (lines != exp_runs) begin
      $fatal(1, "tb_demod: read %0d stimulus lines, expected %0d", lines, exp_runs);
    end
    $display("tb_demod: stimulus done after %0d indices", index);
    stimulus_done = 1'b1;

    // Keep the time base running while the last frames drain
    forever begin
      drive_index(index[0], '0, 1'b0, '0, '0, '0, 1'b0, 1'b0, '0);
      index++;
    end
  end

  // Take frames as the policies say
  initial begin
    int k;
    takes_done   = 1'b0;
    frames_taken = 0;
    wait (rst_n);
    for (k = 0; k < exp_policies; k++) begin
      do @(negedge clk); while (!frame_ready);
      case (policy_kind[k])
        POLICY_TAKE: begin
          repeat (policy_delay[k]) begin
            @(negedge clk);
            if (!frame_ready) $fatal(1, "tb_demod: frame_ready fell before take %0d", k);
          end
          frame_take = 1'b1;
          take_cycle = cycle;
          frames_taken++;
          @(negedge clk);
          frame_take = 1'b0;
        end
        POLICY_SKIP: begin
          do @(negedge clk); while (!drop_event);
        end
        POLICY_COINCIDE: begin
          // No port shows when the next window completes, so watch the strobe inside
          while (!dut.complete) @(negedge clk);
          frame_take = 1'b1;
          take_cycle = cycle;
          frames_taken++;
          @(negedge clk);
          frame_take = 1'b0;
        end
        default: $fatal(1, "tb_demod: unknown policy %0d", policy_kind[k]);
      endcase
      wait (frames_done == frames_taken);
    end
    takes_done = 1'b1;
  end

  // Offset and retune bit that the pass-through puts on tone t of the w-th drained window
  // The loop gives zero to a window with the loop off. A window with the loop on gets a pattern
  // here, so that every bit of the stored offset and the retune bit is seen in the records.
  function automatic logic signed [RECORD_OFFSET_BITS-1:0] loop_offset(int w, int t);
    return RECORD_OFFSET_BITS'((w + 1) * 40503 + t * 9973);
  endfunction

  function automatic logic loop_retune(int w, int t);
    return ((w * 7 + t * 3) % 5) == 0;
  endfunction

  // Pulse bit that capture puts on tone t, whatever the loop's state
  function automatic logic loop_pulse(int w, int t);
    return ((w * 5 + t * 11) % 7) < 2;
  endfunction

  // Check every record
  initial begin
    int w;
    int base;
    logic signed [RECORD_OFFSET_BITS-1:0] offset;
    logic [7:0] flags;
    frames_done = 0;
    tone_seen   = 0;
    forever begin
      @(negedge clk);
      if (rst_n && $isunknown(
              {rec.valid, frame_ready, drop_event, abort_event, saturated_event}
          )) begin
        $fatal(1, "tb_demod: unknown control output");
      end
      if (rst_n && rec.valid) begin
        if (frames_done >= exp_frames) $fatal(1, "tb_demod: more frames than expected");
        w    = frame_window[frames_done];
        base = w * TONES + tone_seen;
        if (tone_seen == 0 && (cycle - take_cycle) > longint'(START_LIMIT)) begin
          $fatal(1, "tb_demod: frame %0d started %0d cycles after its take", frames_done,
                 cycle - take_cycle);
        end
        if (rec.first !== (tone_seen == 0) || rec.last !== (tone_seen == TONES - 1)) begin
          $fatal(1, "tb_demod: frame %0d tone %0d first %0b last %0b", frames_done, tone_seen,
                 rec.first, rec.last);
        end
        if (rec.hdr !== exp_hdr[w]) begin
          $fatal(1, "tb_demod: frame %0d header %p, expected %p", frames_done, rec.hdr, exp_hdr[w]);
        end
        offset = '0;
        flags  = exp_flags[base];
        if (exp_hdr[w].format) begin
          offset = loop_offset(w, tone_seen);
          flags  = flags | (8'(loop_retune(w, tone_seen)) << FLAG_RETUNE);
        end
        if (rec.i !== exp_i[base] || rec.q !== exp_q[base] || rec.flags !== flags
            || rec.offset !== offset || rec.pulse !== loop_pulse(w, tone_seen)) begin
          $fatal(1,
                 "tb_demod: frame %0d (seq %0d) tone %0d: i %h q %h flags %h offset %h pulse %b, expected %h %h %h %h %b",
                 frames_done, rec.hdr.seq, tone_seen, rec.i, rec.q, rec.flags, rec.offset, rec.pulse,
                 exp_i[base], exp_q[base], flags, offset, loop_pulse(w, tone_seen));
        end
        if (rec.last) begin
          $display("tb_demod: frame seq %0d checked (flags %03b, format %0d)", rec.hdr.seq,
                   rec.hdr.win_flags[2:0], rec.hdr.format);
          tone_seen = 0;
          frames_done++;
        end else begin
          tone_seen++;
        end
      end else if (rst_n && tone_seen != 0) begin
        $fatal(1, "tb_demod: gap after tone %0d of frame %0d", tone_seen, frames_done);
      end
    end
  end

  // Return the drained pairs TRACK_LATENCY cycles later, as the loop does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < TRACK_LATENCY; k++) begin
        loop_pipe[k] <= '0;
      end
      loop_window <= 0;
      loop_pair   <= 0;
    end else begin
      loop_pipe[0] <= '{
          valid: drain.valid,
          first: drain.first,
          last: drain.last,
          high: '{
              pulse: loop_pulse(loop_window, 2 * loop_pair + 1),
              retune: drain.win.tag.track && loop_retune(loop_window, 2 * loop_pair + 1),
              offset: drain.win.tag.track ? loop_offset(loop_window, 2 * loop_pair + 1) : '0,
              acc: drain.high
          },
          low: '{
              pulse: loop_pulse(loop_window, 2 * loop_pair),
              retune: drain.win.tag.track && loop_retune(loop_window, 2 * loop_pair),
              offset: drain.win.tag.track ? loop_offset(loop_window, 2 * loop_pair) : '0,
              acc: drain.low
          }
      };
      for (int k = 1; k < TRACK_LATENCY; k++) begin
        loop_pipe[k] <= loop_pipe[k-1];
      end
      if (drain.valid) begin
        loop_pair <= drain.last ? 0 : loop_pair + 1;
        if (drain.last) begin
          loop_window <= loop_window + 1;
        end
      end
    end
  end

  assign track_in = loop_pipe[TRACK_LATENCY-1];

  // Find the cycle of the first pair of window w
  // It is four cycles after the first cycle of index e + 34. That is the first cycle of index
  // e + 36, or its second when a counter load left e + 34 or e + 35 one cycle long.
  function automatic longint expected_drain(int w);
    longint soon_index;
    soon_index = exp_finish[w] + longint'(SOON_INDEX);
    if (soon_index >= longint'(index_first.size())) begin
      return -1;
    end
    return index_first[soon_index] + longint'(SOON_LEAD);
  endfunction

  // Check the drain, the offer and the discards in the cycle before each rising edge
  // Some outputs follow the inputs of their cycle, so they are sampled before the edge and not at
  // the falling edge on which the stimulus changes.
  initial begin
    longint now;
    longint due;
    longint soon;
    int w;
    int base;
    posedges      = 0;
    drains_done   = 0;
    drain_pair    = 0;
    discards_seen = 0;
    ready_due     = -1;
    last_discard  = -1;
    ready_before  = 1'b0;
    hdr_window    = -1;
    wait_window   = -1;
    drain_hdr_checks = 0;
    frame_hdr_checks = 0;
    forever begin
      @(posedge clk);
      now = posedges;
      posedges++;
      if (!rst_n) continue;
      if ($isunknown({drain_soon, drain.valid, discard.valid})) begin
        $fatal(1, "tb_demod: unknown drain or discard output in cycle %0d", now);
      end

      // Drain announcements
      if (drain_soon) begin
        soon_cycles.push_back(now);
      end

      // Pairs of the drain
      if (drain.valid) begin
        if (drains_done >= exp_windows) begin
          $fatal(1, "tb_demod: drain in cycle %0d with every window drained", now);
        end
        w = drains_done;
        if (drain_pair == 0) begin
          due = expected_drain(w);
          if (!drain.first || now != due) begin
            $fatal(1, "tb_demod: window %0d drain starts in cycle %0d (first %0b), expected %0d",
                   w, now, drain.first, due);
          end
          if (soon_cycles.size() == 0) begin
            $fatal(1, "tb_demod: window %0d drained without drain_soon", w);
          end
          soon = soon_cycles.pop_front();
          if (soon != now - longint'(SOON_LEAD)) begin
            $fatal(1, "tb_demod: window %0d drain_soon in cycle %0d, drain in %0d", w, soon, now);
          end
          drain_first[w] = now;
          ready_due      = now + longint'(READY_CYCLE) + 1;
          hdr_window     = w;
        end else if (drain.first) begin
          $fatal(1, "tb_demod: window %0d pair %0d marked first", w, drain_pair);
        end
        if (drain.last !== (drain_pair == PAIRS - 1)) begin
          $fatal(1, "tb_demod: window %0d pair %0d last %0b", w, drain_pair, drain.last);
        end
        if (drain.win.tag !== exp_tag[w] || drain.win.after_land !== exp_after_land[w]
            || drain.win.win_flags !== exp_hdr[w].win_flags[2:0]) begin
          $fatal(1,
                 "tb_demod: window %0d pair %0d tag %h after-land %0b flags %03b, expected %h %0b %03b",
                 w, drain_pair, drain.win.tag, drain.win.after_land, drain.win.win_flags,
                 exp_tag[w], exp_after_land[w], exp_hdr[w].win_flags[2:0]);
        end
        base = w * TONES + 2 * drain_pair;
        if (drain.low.i !== exp_i[base] || drain.low.q !== exp_q[base]
            || drain.low.sat !== exp_flags[base][FLAG_SATURATED]
            || drain.high.i !== exp_i[base+1] || drain.high.q !== exp_q[base+1]
            || drain.high.sat !== exp_flags[base+1][FLAG_SATURATED]) begin
          $fatal(1, "tb_demod: window %0d pair %0d: %h %h %0b, %h %h %0b, expected %h %h, %h %h", w,
                 drain_pair, drain.low.i, drain.low.q, drain.low.sat, drain.high.i, drain.high.q,
                 drain.high.sat, exp_i[base], exp_q[base], exp_i[base+1], exp_q[base+1]);
        end
        if (drain.last) begin
          $display("tb_demod: window %0d drained from cycle %0d (after-land %0b, tag %h)", w,
                   drain_first[w], drain.win.after_land, drain.win.tag);
          drain_pair = 0;
          drains_done++;
        end else begin
          drain_pair++;
        end
      end else if (drain_pair != 0) begin
        $fatal(1, "tb_demod: gap after pair %0d of window %0d", drain_pair, drains_done);
      end

      // The drained window's header, from its first pair until the next window finishes
      if (hdr_window >= 0 && !(hdr_window + 1 < exp_windows
          && exp_finish[hdr_window+1] < longint'(index_first.size())
          && now > index_first[exp_finish[hdr_window+1]])) begin
        if (drain_hdr !== exp_hdr[hdr_window]) begin
          $fatal(1, "tb_demod: window %0d drain header %p in cycle %0d, expected %p", hdr_window,
                 drain_hdr, now, exp_hdr[hdr_window]);
        end
        drain_hdr_checks++;
      end

      // The waiting frame's header, which is that of the window drained last
      if (now == ready_due) begin
        wait_window = hdr_window;
      end
      if (frame_ready) begin
        if (wait_window < 0 || frame_hdr !== exp_hdr[wait_window]) begin
          $fatal(1, "tb_demod: frame header %p in cycle %0d, expected that of window %0d", frame_hdr,
                 now, wait_window);
        end
        frame_hdr_checks++;
      end

      // The frame is offered exactly in the cycle after its drain's last cycle
      if (frame_ready && !ready_before && now != ready_due) begin
        $fatal(1, "tb_demod: frame_ready rose in cycle %0d, expected %0d", now, ready_due);
      end
      if (now == ready_due && !frame_ready) begin
        $fatal(1, "tb_demod: no frame offered in cycle %0d", now);
      end
      ready_before = frame_ready;

      // Discards in start order, held behind a completed window until its drain has ended
      if (discard.valid) begin
        if (discards_seen >= exp_discards) begin
          $fatal(1, "tb_demod: discard in cycle %0d beyond the %0d expected", now, exp_discards);
        end
        due = index_first[discard_index[discards_seen]] +
            longint'(discard_position[discards_seen]) + 1;
        if (discard_prior[discards_seen] > 0) begin
          w = discard_prior[discards_seen] - 1;
          soon = expected_drain(w);
          if (soon < 0) begin
            $fatal(1, "tb_demod: discard %0d in cycle %0d before window %0d drains", discards_seen,
                   now, w);
          end
          if (due <= soon + longint'(READY_CYCLE)) begin
            due = soon + longint'(READY_CYCLE) + 1;
          end
        end
        if (last_discard >= 0 && due <= last_discard) begin
          due = last_discard + 1;
        end
        if (now != due || discard.win.tag !== discard_tag[discards_seen]
            || discard.win.after_land !== 1'b0 || discard.win.win_flags !== 3'b000) begin
          $fatal(1, "tb_demod: discard %0d in cycle %0d with %p, expected cycle %0d tag %h",
                 discards_seen, now, discard.win, due, discard_tag[discards_seen]);
        end
        $display("tb_demod: discard %0d handed over in cycle %0d (tag %h)", discards_seen, now,
                 discard.win.tag);
        last_discard = now;
        discards_seen++;
      end
    end
  end

  // Count event pulses
  initial begin
    drops_seen     = 0;
    aborts_seen    = 0;
    saturated_seen = 0;
    forever begin
      @(negedge clk);
      if (rst_n) begin
        drops_seen += int'(drop_event);
        aborts_seen += int'(abort_event);
        saturated_seen += int'(saturated_event);
      end
    end
  end

  // Finish once every policy has run and the events have settled
  initial begin
    wait (stimulus_done && takes_done);
    repeat (200) @(negedge clk);
    if (frame_ready) $fatal(1, "tb_demod: a frame still waits at the end");
    if (frames_done != exp_frames) begin
      $fatal(1, "tb_demod: %0d frames, expected %0d", frames_done, exp_frames);
    end
    if (drops_seen != exp_drops) begin
      $fatal(1, "tb_demod: %0d drop events, expected %0d", drops_seen, exp_drops);
    end
    if (aborts_seen != exp_aborts) begin
      $fatal(1, "tb_demod: %0d abort events, expected %0d", aborts_seen, exp_aborts);
    end
    if (saturated_seen != exp_saturated) begin
      $fatal(1, "tb_demod: %0d saturated events, expected %0d", saturated_seen, exp_saturated);
    end
    if (drains_done != exp_windows || soon_cycles.size() != 0) begin
      $fatal(1, "tb_demod: %0d windows drained, expected %0d, %0d announcements left", drains_done,
             exp_windows, soon_cycles.size());
    end
    if (discards_seen != exp_discards) begin
      $fatal(1, "tb_demod: %0d discards handed over, expected %0d", discards_seen, exp_discards);
    end
    $display("tb_demod: %0d frames, %0d drops, %0d aborts, %0d saturated windows, %0d cycles",
             frames_done, drops_seen, aborts_seen, saturated_seen, cycle);
    $display("tb_demod: %0d windows drained, %0d discards handed over, pairs returned after %0d cycles",
             drains_done, discards_seen, TRACK_LATENCY);
    $display("tb_demod: drain header checked in %0d cycles, frame header in %0d", drain_hdr_checks,
             frame_hdr_checks);
    $display("PASS tb_demod");
    $finish;
  end

endmodule
