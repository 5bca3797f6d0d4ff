// Demodulator unit testbench

module tb_demod;
  import tbx_pkg::*;

  localparam cfg_t CFG = CFG_BUILD;
  localparam int unsigned TONES = CFG.tones;
  localparam int unsigned MAX_FRAMES = 64;
  localparam int unsigned MAX_POLICIES = 64;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned START_LIMIT = 8;
  localparam int unsigned PROGRESS_INDICES = 8192;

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
  logic                      frame_ready;
  logic                      frame_take;
  rec_t                      rec;
  logic                      drop_event;
  logic                      abort_event;
  logic                      saturated_event;

  // Expected results
  frame_hdr_t                exp_hdr         [        MAX_FRAMES];
  logic       [ACC_BITS-1:0] exp_i           [MAX_FRAMES * TONES];
  logic       [ACC_BITS-1:0] exp_q           [MAX_FRAMES * TONES];
  logic       [         7:0] exp_flags       [MAX_FRAMES * TONES];
  policy_e                   policy_kind     [      MAX_POLICIES];
  int                        policy_delay    [      MAX_POLICIES];
  int                        exp_runs;
  int                        exp_policies;
  int                        exp_frames;
  int                        exp_drops;
  int                        exp_aborts;
  int                        exp_saturated;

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

  tbx_demod #(
      .CFG   (CFG),
      .refs_t(refs_t),
      .req_t (anly_out_t),
      .rsp_t (rec_t)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .tick           (tick),
      .refs           (refs),
      .anly           (anly),
      .desc_push      (desc_push),
      .flush          (flush),
      .frame_ready    (frame_ready),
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
      if (cycle > longint'(WATCHDOG_CYCLES)) begin
        $fatal(1, "tb_demod: watchdog after %0d cycles, %0d of %0d frames seen", cycle,
               frames_done, exp_frames);
      end
    end
  end

  // Load the expected frames, take policies and counts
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

    fd = $fopen({vectors, "/counts.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_demod: cannot open %s/counts.txt", vectors);
    items = $fscanf(
        fd,
        "%d %d %d %d %d %d",
        exp_runs,
        exp_policies,
        exp_frames,
        exp_drops,
        exp_aborts,
        exp_saturated
    );
    if (items != 6) $fatal(1, "tb_demod: bad counts.txt");
    $fclose(fd);
    if (exp_frames > MAX_FRAMES || exp_policies > MAX_POLICIES) begin
      $fatal(1, "tb_demod: %0d frames and %0d policies exceed the testbench arrays", exp_frames,
             exp_policies);
    end

    fd = $fopen({vectors, "/takes.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_demod: cannot open %s/takes.txt", vectors);
    for (int k = 0; k < exp_policies; k++) begin
      items = $fscanf(fd, "%d %d", policy, policy_delay[k]);
      if (items != 2) $fatal(1, "tb_demod: bad takes.txt line %0d", k);
      policy_kind[k] = policy_e'(policy);
    end
    $fclose(fd);

    fd = $fopen({vectors, "/frames.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_demod: cannot open %s/frames.txt", vectors);
    for (int f = 0; f < exp_frames; f++) begin
      items =
          $fscanf(fd, "%h %h %h %h %h %h %h", seq, epoch, timestamp, n, win_flags, sweep, first);
      if (items != 7) $fatal(1, "tb_demod: bad header of expected frame %0d", f);
      exp_hdr[f] = '{
          seq: seq,
          epoch: epoch,
          timestamp: timestamp,
          n: n,
          win_flags: win_flags,
          sweep: sweep,
          first: first
      };
      for (int t = 0; t < TONES; t++) begin
        items = $fscanf(fd, "%h %h %h", exp_i[f*TONES+t], exp_q[f*TONES+t], exp_flags[f*TONES+t]);
        if (items != 3) $fatal(1, "tb_demod: bad tone %0d of expected frame %0d", t, f);
      end
    end
    $fclose(fd);
    $display("tb_demod: %0d stimulus lines, %0d frames, %0d drops, %0d aborts expected", exp_runs,
             exp_frames, exp_drops, exp_aborts);
  endtask

  // Present one channel sample for its two cycles
  // A counter load is raised in the second cycle, and the discard follows in the first cycle of
  // the next channel sample, as the time base drives them.
  task automatic drive_index(input logic parity, input sideband_t sideband, input logic ovr,
                             input logic [1:0] control, input chan_word_t chan,
                             input logic [2*TONES-1:0] signs, input logic push,
                             input logic push_phase, input desc_t desc);
    for (int phase = 0; phase < 2; phase++) begin
      @(negedge clk);
      tick.count     = tick.count + TIME_BITS'(SAMPLES_PER_CYCLE);
      tick.cs_first  = (phase == 0);
      tick.parity    = parity;
      refs.sideband  = sideband;
      refs.sign      = signs;
      anly.chan      = chan;
      anly.ovr       = ovr;
      desc_push.push = push && (phase == int'(push_phase));
      desc_push.desc = desc;
      flush.load     = control[0] && (phase == 1);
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
    logic [1:0] control;
    logic push;
    logic push_phase;
    logic [EPOCH_BITS-1:0] epoch;
    logic [WINDOW_BITS-1:0] n;
    logic [TIME_BITS-1:0] timestamp;
    logic [SWEEP_BITS-1:0] sweep;
    logic first;
    desc_t desc;
    logic [CHANNELS*32-1:0] chan;
    logic [2*TONES-1:0] signs;

    if (!$value$plusargs("vectors=%s", vectors)) begin
      $fatal(1, "tb_demod: give the vector folder with +vectors=DIR");
    end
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

    fd = $fopen({vectors, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_demod: cannot open %s/stim.txt", vectors);
    index = 0;
    lines = 0;
    forever begin
      items = $fscanf(
          fd,
          "%d %h %h %h %h %h %h %h %h %h %h %h %h",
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
          chan,
          signs
      );
      if (items != 13) break;
      desc = '{epoch: epoch, n: n, timestamp: timestamp, sweep: sweep, first: first};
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

  // Check every record
  initial begin
    logic [$clog2(MAX_FRAMES*TONES)-1:0] base;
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
        base = $bits(base)'(frames_done * TONES + tone_seen);
        if (tone_seen == 0 && (cycle - take_cycle) > longint'(START_LIMIT)) begin
          $fatal(1, "tb_demod: frame %0d started %0d cycles after its take", frames_done,
                 cycle - take_cycle);
        end
        if (rec.first !== (tone_seen == 0) || rec.last !== (tone_seen == TONES - 1)) begin
          $fatal(1, "tb_demod: frame %0d tone %0d first %0b last %0b", frames_done, tone_seen,
                 rec.first, rec.last);
        end
        if (rec.hdr !== exp_hdr[frames_done]) begin
          $fatal(1, "tb_demod: frame %0d header %p, expected %p", frames_done, rec.hdr,
                 exp_hdr[frames_done]);
        end
        if (rec.i !== exp_i[base] || rec.q !== exp_q[base] || rec.flags !== exp_flags[base]) begin
          $fatal(1, "tb_demod: frame %0d (seq %0d) tone %0d: i %h q %h flags %h, expected %h %h %h",
                 frames_done, rec.hdr.seq, tone_seen, rec.i, rec.q, rec.flags, exp_i[base],
                 exp_q[base], exp_flags[base]);
        end
        if (rec.last) begin
          $display("tb_demod: frame seq %0d checked (flags %03b)", rec.hdr.seq,
                   rec.hdr.win_flags[2:0]);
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
    $display("tb_demod: %0d frames, %0d drops, %0d aborts, %0d saturated windows, %0d cycles",
             frames_done, drops_seen, aborts_seen, saturated_seen, cycle);
    $display("PASS tb_demod");
    $finish;
  end

endmodule
