// Register and time base test environment

`timescale 1ns / 1ps

module tb_regs_env
  import tbx_pkg::*;
#(
    parameter cfg_t CFG = CFG_SMALL,
    parameter logic [31:0] SEED = 32'h1
) (
    input  logic clk,
    output logic done
);

  // Checks widen int operands to longint throughout, which is intended.
  /* verilator lint_off WIDTHEXPAND */

  localparam int unsigned TONES = CFG.tones;
  localparam realtime DRIVE_SKEW = 0.2ns;
  localparam longint LANES_LEAD = 4;
  localparam longint PIPE_TAIL = 40;
  localparam longint FIRST_START = 64;
  localparam int unsigned STAGING_CASES = (TONES > 64) ? 2 : 4;

  // Register map as the interface chapter gives it
  localparam logic [15:0] ID = 16'h000;
  localparam logic [15:0] CONFIG = 16'h004;
  localparam logic [15:0] CONTROL = 16'h008;
  localparam logic [15:0] STATUS = 16'h00C;
  localparam logic [15:0] ERROR = 16'h010;
  localparam logic [15:0] N_NEXT = 16'h014;
  localparam logic [15:0] N_ACTIVE = 16'h018;
  localparam logic [15:0] N_PENDING = 16'h01C;
  localparam logic [15:0] COMMIT = 16'h020;
  localparam logic [15:0] EPOCH = 16'h024;
  localparam logic [15:0] DELAY = 16'h028;
  localparam logic [15:0] HEADROOM = 16'h02C;
  localparam logic [15:0] FE_CONTROL = 16'h030;
  localparam logic [15:0] IQ_GAIN = 16'h034;
  localparam logic [15:0] IQ_PHASE = 16'h038;
  localparam logic [15:0] DC_RE = 16'h03C;
  localparam logic [15:0] DC_IM = 16'h040;
  localparam logic [15:0] COUNT_LO = 16'h044;
  localparam logic [15:0] COUNT_HI = 16'h048;
  localparam logic [15:0] COUNTER_BASE = 16'h080;
  localparam logic [15:0] SWEEP_STEP = 16'h0C0;
  localparam logic [15:0] SWEEP_K = 16'h0C4;
  localparam logic [15:0] SWEEP_COUNT = 16'h0C8;
  localparam logic [15:0] SWEEP_END = 16'h0CC;
  localparam logic [15:0] SWEEP_CONTROL = 16'h0D0;
  localparam logic [15:0] SWEEP_STATUS = 16'h0D4;
  localparam logic [15:0] PPS_CONTROL = 16'h180;
  localparam logic [15:0] PPS_CONFIG = 16'h184;
  localparam logic [15:0] PPS_WIDTH = 16'h188;
  localparam logic [15:0] PPS_PERIOD = 16'h18C;
  localparam logic [15:0] PPS_TOLERANCE = 16'h190;
  localparam logic [15:0] PPS_LOAD_LO = 16'h194;
  localparam logic [15:0] PPS_LOAD_HI = 16'h198;
  localparam logic [15:0] PPS_STATUS = 16'h19C;
  localparam logic [15:0] PPS_CAPTURE_LO = 16'h1A0;
  localparam logic [15:0] PPS_COUNTER_BASE = 16'h1A8;
  localparam logic [15:0] TRACK_MODE = 16'h200;
  localparam logic [15:0] TRACK_STATUS = 16'h204;
  localparam logic [15:0] TRACK_SCALE = 16'h208;
  localparam logic [15:0] TRACK_GAIN = 16'h20C;
  localparam logic [15:0] TRACK_BOUND = 16'h210;
  localparam logic [15:0] TRACK_OUTLIER = 16'h214;
  localparam logic [15:0] TRACK_STEP = 16'h218;
  localparam logic [15:0] TRACK_COUNTER_BASE = 16'h220;
  localparam logic [15:0] CAPTURE_MODE = 16'h280;
  localparam logic [15:0] CAPTURE_STATUS = 16'h284;
  localparam logic [15:0] CAPTURE_CONTROL = 16'h288;
  localparam logic [15:0] CAPTURE_TIMING = 16'h28C;
  localparam logic [15:0] CAPTURE_COINCIDENCE = 16'h290;
  localparam logic [15:0] CAPTURE_COUNTER_BASE = 16'h2A0;
  localparam logic [15:0] CAPTURE_REGION_BASE = 16'h4000;
  localparam logic [15:0] EXCITATION = 16'h300;
  localparam logic [15:0] EXCITATION_STATUS = 16'h304;
  localparam logic [15:0] PLAN_NEXT = 16'h308;
  localparam logic [15:0] PLAN_NEXT_SEED = 16'h30C;
  localparam logic [15:0] PLAN_ACTIVE = 16'h310;
  localparam logic [15:0] PLAN_ACTIVE_SEED = 16'h314;
  localparam logic [15:0] REGION_BASE = 16'hC000;
  localparam logic [15:0] TABLE_BASE = 16'h8000;
  localparam int unsigned COUNTERS = 7;

  localparam int unsigned E_N_ILLEGAL = 0;
  localparam int unsigned E_COMMIT = 1;
  localparam int unsigned E_START = 2;
  localparam int unsigned E_TABLE = 3;
  localparam int unsigned E_DELAY = 4;
  localparam int unsigned E_VALUE = 5;
  localparam int unsigned E_ADDRESS = 6;
  localparam int unsigned E_SWEEP = 7;

  localparam logic [31:0] START = 32'h1;
  localparam logic [31:0] STOP = 32'h2;
  localparam logic [31:0] SWAP = 32'h1;
  localparam logic [31:0] NEW_N = 32'h2;
  localparam logic [31:0] PLAN = 32'h4;
  localparam logic [31:0] GO = 32'h1;
  localparam logic [31:0] RETURN = 32'h1;
  localparam logic [31:0] ARM = 32'h1;
  localparam logic [31:0] DISARM = 32'h2;
  localparam logic [31:0] PPS_ARMED = 32'h2;
  localparam logic [31:0] STATUS_SETTINGS = 32'h200;
  localparam logic [31:0] STATUS_SWEEP = 32'h400;
  localparam logic [31:0] STATUS_PENDING = 32'h8;
  localparam logic [31:0] STATUS_STAGING = 32'h10;
  localparam logic [31:0] RUN = 32'h1;
  localparam logic [31:0] HOLD = 32'h2;
  localparam logic [31:0] LOOP_ON = 32'h1;
  localparam logic [31:0] IN_FLIGHT = 32'h2;
  localparam logic [31:0] RETURN_PENDING = 32'h4;
  localparam logic [31:0] TRACK_PASS = 32'h8;
  localparam logic [31:0] SQUARE = 32'h1;
  localparam logic [31:0] EXCITE_HELD = 32'h2;
  localparam longint TRACK_PIPE_TAIL = PIPE_TAIL + 1;
  localparam longint REGION_WAIT_LIMIT = 3 * TONES / 2 + 32;
  localparam logic [31:0] SWEEP_RUNNING = 32'h1_0000;
  localparam logic [31:0] SWEEP_LATE = 32'h2_0000;
  localparam longint HEADROOM_LAG = 8;
  localparam longint FE_LAG = 10;
  localparam longint CAPTURE_WAIT_LIMIT = TONES / 2 + 32;
  localparam int unsigned CAPTURE_COUNTERS = 8;
  localparam logic [31:0] CAPTURE_ON = 32'h01;
  localparam logic [31:0] CAPTURE_BOTH = 32'h10;
  localparam logic [31:0] CAPTURE_EVENTS = 32'h20;

  // One marker seen or expected at a generator index
  typedef struct {
    longint g;
    bit     start;
    bit     finish;
    bit     abort_win;
    bit     land;
    bit     first;
    longint epoch;
    int     n;
    longint sweep;
  } mark_t;

  // One staging write seen at the lanes
  typedef struct {
    longint cycle;
    int     tone;
    int     wq;
    int     wr;
    int     offset;
    int     amp;
    bit     enable;
  } write_t;

  // One table entry
  typedef struct {
    int w;
    int offset;
    int amp;
    bit enable;
  } entry_t;

  string                          name;
  logic                           rst_n;
  longint                         cyc;
  apb_req_t                       apb_req;
  apb_rsp_t                       apb_rsp;
  time_req_t                      time_req;
  time_rsp_t                      time_rsp;
  stage_wr_t                      stage_wr;
  tone_cfg_t                      tone_cfg;
  logic       [HEADROOM_BITS-1:0] headroom;
  fe_cfg_t                        fe_cfg;
  fe_status_t                     fe_status;
  events_t                        events;
  tick_t                          tick;
  gen_ctl_t                       gen_ctl;
  desc_push_t                     desc_push;

  // Monitor records
  mark_t                          seen         [    $];
  mark_t                          want         [    $];
  write_t                         writes       [    $];
  longint                         ready_rise   [    $];
  longint                         landed_at    [    $];
  longint                         settled_at   [    $];
  fe_cfg_t                        fe_seen      [longint];
  int                             headroom_seen[longint];
  longint                         delay_writes [    $];
  bit                             ready_before;
  bit                             push_due;
  longint                         push_index;
  bit                             run_before;
  longint                         epoch_seen;
  longint                         count_jump;

  // Lane stand-in: staged and active parameters of every tone
  write_t                         staged       [TONES];
  write_t                         active       [TONES];

  // Unit pages and PPS
  mon_cfg_t                       mon_cfg;
  mon_events_t                    mon_events = '0;
  pps_cfg_t                       pps_cfg;
  pps_status_t                    pps_status;
  time_flush_t                    time_flush;
  logic                           pps = 1'b0;

  // Tracking loop stand-in
  track_ctl_t                     track_ctl;
  track_status_t                  track_status = '0;
  int                             decided      [TONES];
  logic       [31:0]              region_word  [TONES] [4];
  int                             region_latency = 1;
  longint                         region_busy_until = -1;
  longint                         region_done_at;
  longint                         region_accesses;
  longint                         track_landed_at[$];
  longint                         cancel_at    [$];
  longint                         pass_reads;
  longint                         mode_changed_at;
  longint                         hold_rose_at;
  longint                         stage_cancel_at[$];
  longint                         track_pass_cycles;
  longint                         host_pass_cycles;
  track_tag_t                     tag_seen;

  // Capture stand-in, and the capture tags seen at starts and at the register
  capture_ctl_t                   capture_ctl;
  capture_status_t                capture_status = '0;
  event_status_t                  event_status = '0;
  crest_report_t                  crest_report = '0;
  logic       [31:0]              capture_word [TONES] [4];
  int                             capture_latency = 1;
  longint                         capture_busy_until = -1;
  longint                         capture_done_at;
  longint                         capture_accesses;
  capture_tag_t                   capture_at_start[longint];
  capture_tag_t                   capture_before;
  longint                         capture_changed_at[$];
  excite_e                        excite_before;
  longint                         excite_changed_at[$];
  bit                             plan_enable;
  logic                    [31:0] plan_seed;

  // Test model
  entry_t                         table_model  [    2] [TONES];
  longint                         epoch_model;
  longint                         sweep_model;
  int                             delay_model;

  tbx_regs #(
      .CFG  (CFG),
      .req_t(apb_req_t),
      .rsp_t(apb_rsp_t)
  ) u_regs (
      .clk      (clk),
      .rst_n    (rst_n),
      .apb_req  (apb_req),
      .apb_rsp  (apb_rsp),
      .time_req (time_req),
      .time_rsp (time_rsp),
      .stage_wr (stage_wr),
      .tone_cfg (tone_cfg),
      .headroom (headroom),
      .fe_cfg   (fe_cfg),
      .fe_status (fe_status),
      .events    (events),
      .mon_cfg   (mon_cfg),
      .mon_events(mon_events),
      .pps_cfg   (pps_cfg),
      .pps_status(pps_status),
      .track_ctl   (track_ctl),
      .track_status(track_status),
      .capture_ctl   (capture_ctl),
      .capture_status(capture_status),
      .event_status  (event_status),
      .crest_report  (crest_report)
  );

  tbx_time #(
      .CFG  (CFG),
      .req_t(time_req_t),
      .rsp_t(time_rsp_t)
  ) u_time (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (time_req),
      .rsp      (time_rsp),
      .tick     (tick),
      .gen_ctl   (gen_ctl),
      .desc_push (desc_push),
      .pps       (pps),
      .pps_cfg   (pps_cfg),
      .pps_status(pps_status),
      .flush     (time_flush)
  );

  // Count cycles from the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cyc <= 0;
    end else begin
      cyc <= cyc + 1;
    end
  end

  // Check
  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      $fatal(1, "tb_regs %s: cycle %0d: %s", name, cyc, what);
    end
  endfunction

  function automatic void check_value(input string what, input longint got, input longint expected);
    if (got != expected) begin
      $fatal(1, "tb_regs %s: cycle %0d: %s is 0x%0h, expected 0x%0h", name, cyc, what, got,
             expected);
    end
  endfunction

  // Watch the time base, the markers, the descriptors and the staging writes
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      check_value("count", longint'(tick.count), 4 * cyc + count_jump);
      check_value("count response", longint'(time_rsp.count), 4 * cyc + count_jump);
      check(tick.cs_first === (cyc % 2 == 0), "channel-sample phase");
      check(tick.parity === 1'((cyc / 2) % 2), "parity");

      if (desc_push.push) begin
        check(push_due, "descriptor without a window start");
        check_value("descriptor timestamp", longint'(desc_push.desc.timestamp), 8 * push_index);
        seen[seen.size()-1].sweep = longint'(desc_push.desc.sweep);
        check_value("sweep index at a start", longint'(time_rsp.sweep_active),
                    longint'(desc_push.desc.sweep));
        seen[seen.size()-1].epoch = longint'(desc_push.desc.epoch);
        seen[seen.size()-1].n     = int'(desc_push.desc.n);
        seen[seen.size()-1].first = desc_push.desc.first;
        check_value("epoch register at a start", longint'(time_rsp.epoch),
                    longint'(desc_push.desc.epoch));
        check(time_rsp.capture == desc_push.desc.capture, "capture status at a start");
        capture_at_start[push_index] = desc_push.desc.capture;
        check_value("N_ACTIVE at a start", longint'(time_rsp.n_active), longint'(desc_push.desc.n));
        check_value("epoch step", longint'(desc_push.desc.epoch),
                    epoch_seen + (desc_push.desc.first ? 1 : 0));
        epoch_seen = longint'(desc_push.desc.epoch);
      end else begin
        check(!push_due, "window start without a descriptor");
      end
      push_due = 1'b0;

      if (tick.cs_first) begin
        if (gen_ctl.win_start) begin
          check(gen_ctl.run, "run at a window start");
        end else if (gen_ctl.marker.finish) begin
          check(!gen_ctl.run, "run after a stop");
        end else begin
          check(gen_ctl.run == run_before, "run changed without a marker");
        end
        run_before = gen_ctl.run;
        check(gen_ctl.marker.start == gen_ctl.win_start, "start marker");
        check(!gen_ctl.marker.clip, "clip marker");
        if (gen_ctl.win_start || gen_ctl.marker.finish || gen_ctl.marker.abort_win) begin
          mark_t mark;
          mark.g         = cyc / 2;
          mark.start     = gen_ctl.win_start;
          mark.finish    = gen_ctl.marker.finish;
          mark.abort_win = gen_ctl.marker.abort_win;
          mark.land      = gen_ctl.land;
          mark.first     = 1'b0;
          mark.epoch     = 0;
          mark.n         = 0;
          seen.push_back(mark);
          push_due   = gen_ctl.win_start;
          push_index = cyc / 2;
        end
        if (gen_ctl.land) begin
          for (int tone = 0; tone < TONES; tone++) begin
            active[tone] = staged[tone];
          end
        end
      end

      if (stage_wr.valid) begin
        write_t item;
        item.cycle  = cyc;
        item.tone   = int'(stage_wr.tone);
        item.wq     = int'(stage_wr.wq);
        item.wr     = int'(stage_wr.wr);
        item.offset = int'(stage_wr.offset);
        item.amp    = int'(stage_wr.amp);
        item.enable = stage_wr.enable;
        writes.push_back(item);
        check(item.tone < TONES, "staging tone index");
        staged[item.tone] = item;
      end

      if (time_req.change_ready && !ready_before) begin
        ready_rise.push_back(cyc);
      end
      ready_before = time_req.change_ready;

      if (time_rsp.landed) begin
        landed_at.push_back(cyc);
      end

      if (time_rsp.settings_landed) begin
        settled_at.push_back(cyc);
      end

      if (time_rsp.capture != capture_before) begin
        capture_changed_at.push_back(cyc);
      end
      capture_before = time_rsp.capture;

      if (tone_cfg.excite != excite_before) begin
        excite_changed_at.push_back(cyc);
        check(tick.cs_first, "excitation mode changed in the second cycle of a channel sample");
      end
      excite_before = tone_cfg.excite;

      if (tick.cs_first) begin
        fe_seen[cyc/2] = fe_cfg;
      end else begin
        headroom_seen[cyc/2-HEADROOM_LAG] = int'(headroom);
      end

      if (tone_cfg.delay_wr) begin
        delay_writes.push_back(cyc);
        check_value("delay at its write pulse", longint'(tone_cfg.delay), delay_model);
      end
    end else begin
      ready_before   = 1'b0;
      push_due       = 1'b0;
      run_before     = 1'b0;
      capture_before = '0;
      excite_before  = EXCITE_SINE;
    end
  end

  // Answer the capture region as tbx_pulse does, capture_latency cycles into its access, counted
  // from the end of a busy span when one is set
  initial begin
    logic [31:0] rdata_next;
    bit done_next;
    bit done_before;
    longint waited;
    capture_ctl_t held;
    done_before = 1'b0;
    waited = 0;
    held = '0;
    forever begin
      @(negedge clk);
      done_next  = 1'b0;
      rdata_next = '0;
      if (rst_n !== 1'b1) begin
        waited = 0;
      end else begin
        if (done_before) begin
          check(!capture_ctl.region_access, "capture region request held after region_done");
        end
        check(!(capture_ctl.region_access && track_ctl.region_access),
              "both regions asked at once");
        if (capture_status.region_done) begin
          check(apb_rsp.pready === 1'b1, "no APB completion in the cycle of region_done");
          check(!$isunknown(apb_rsp.prdata), "unknown read data of a capture region access");
          capture_done_at = cyc;
          waited = 0;
        end else if (capture_ctl.region_access) begin
          if (waited > 0) begin
            check(capture_ctl.region_write == held.region_write
                  && capture_ctl.region_tone == held.region_tone
                  && capture_ctl.region_word == held.region_word
                  && (!held.region_write || capture_ctl.region_wdata == held.region_wdata),
                  "capture region request changed while waiting");
          end else begin
            capture_accesses++;
          end
          held = capture_ctl;
          waited++;
          check(apb_rsp.pready !== 1'b1, "capture region access completed without region_done");
          check(int'(capture_ctl.region_tone) < TONES, "capture region tone beyond the tone count");
          check(!capture_ctl.region_write || capture_ctl.region_word < 2,
                "write of a read-only capture word reached the capture unit");
          if (cyc >= capture_busy_until && waited >= capture_latency) begin
            done_next = 1'b1;
            if (capture_ctl.region_write) begin
              capture_word[capture_ctl.region_tone][capture_ctl.region_word] =
                  capture_ctl.region_wdata;
            end else begin
              rdata_next = capture_word[capture_ctl.region_tone][capture_ctl.region_word];
            end
          end
        end else begin
          waited = 0;
        end
        done_before = capture_status.region_done;
      end
      @(posedge clk);
      #(DRIVE_SKEW);
      capture_status.region_done  = done_next;
      capture_status.region_rdata = rdata_next;
    end
  end

  // Answer for the loop: the region, the offsets of a tracking pass, and the landings seen
  // The region answers region_latency cycles into its access, counted from the end of a busy span
  // when one is set. The offset of a tone read by a tracking pass comes two cycles after the read.
  initial begin
    logic signed [TRACK_OFFSET_BITS-1:0] offset_next;
    logic signed [TRACK_OFFSET_BITS-1:0] offset_late;
    logic [31:0] rdata_next;
    bit done_next;
    bit done_before;
    longint waited;
    track_ctl_t held;
    track_mode_e held_mode;
    bit hold_before;
    offset_late = '0;
    done_before = 1'b0;
    held_mode = TRACK_OFF;
    hold_before = 1'b0;
    waited = 0;
    held = '0;
    forever begin
      @(negedge clk);
      done_next   = 1'b0;
      rdata_next  = '0;
      offset_next = '0;
      if (rst_n !== 1'b1) begin
        waited = 0;
      end else begin
        if (done_before) begin
          check(!track_ctl.region_access, "region request held after region_done");
        end
        if (track_status.region_done) begin
          check(apb_rsp.pready === 1'b1, "no APB completion in the cycle of region_done");
          check(!$isunknown(apb_rsp.prdata), "unknown read data of a region access");
          region_done_at = cyc;
          waited = 0;
        end else if (track_ctl.region_access) begin
          if (waited > 0) begin
            check(track_ctl.region_write == held.region_write
                  && track_ctl.region_tone == held.region_tone
                  && track_ctl.region_word == held.region_word
                  && (!held.region_write || track_ctl.region_wdata == held.region_wdata),
                  "region request changed while waiting");
          end else begin
            region_accesses++;
          end
          held = track_ctl;
          waited++;
          check(apb_rsp.pready !== 1'b1, "region access completed without region_done");
          check(int'(track_ctl.region_tone) < TONES, "region tone beyond the tone count");
          check(!track_ctl.region_write || track_ctl.region_word < 2,
                "write of a read-only region word reached the loop");
          if (cyc >= region_busy_until && waited >= region_latency) begin
            done_next = 1'b1;
            if (track_ctl.region_write) begin
              region_word[track_ctl.region_tone][track_ctl.region_word] =
                  (track_ctl.region_word == 0) ? track_ctl.region_wdata
                                               : {31'd0, track_ctl.region_wdata[0]};
            end else begin
              rdata_next = region_word[track_ctl.region_tone][track_ctl.region_word];
            end
          end
        end else begin
          waited = 0;
        end
        done_before = track_status.region_done;
        if (track_ctl.pass_read) begin
          pass_reads++;
          offset_next = TRACK_OFFSET_BITS'(decided[track_ctl.pass_tone]);
        end
        if (time_rsp.track_landed) begin
          track_landed_at.push_back(cyc);
        end
        if (track_ctl.cancel) begin
          cancel_at.push_back(cyc);
        end
        if (track_ctl.mode != held_mode) begin
          mode_changed_at = cyc;
        end
        held_mode = track_ctl.mode;
        if (track_ctl.hold && !hold_before) begin
          hold_rose_at = cyc;
        end
        hold_before = track_ctl.hold;
        if (u_regs.u_change.table_req.stage_cancel) begin
          stage_cancel_at.push_back(cyc);
          check(u_regs.u_change.table_req.stage_start || u_regs.u_change.sweep_rsp.cancel,
                "tracking pass abandoned without the start of the host pass");
        end
        if (u_regs.u_change.table_rsp.stage_busy) begin
          if (u_regs.u_change.table_req.stage_track) begin
            track_pass_cycles++;
          end else begin
            host_pass_cycles++;
          end
        end
        if (desc_push.push) begin
          tag_seen = desc_push.desc.tag;
        end
        check(!time_req.change_cancel || (track_ctl.cancel && time_req.change_track),
              "sequencer cancel without a tracking change");
      end
      @(posedge clk);
      #(DRIVE_SKEW);
      track_status.region_done  = done_next;
      track_status.region_rdata = rdata_next;
      track_status.pass_offset  = offset_late;
      offset_late               = offset_next;
    end
  end

  // Expected split of a table word
  function automatic int split_q(input int w, input int n);
    longint reduced;
    reduced = longint'(w) % longint'(n);
    return int'((reduced * 65536) / longint'(n));
  endfunction

  function automatic int split_r(input int w, input int n);
    longint reduced;
    reduced = longint'(w) % longint'(n);
    return int'((reduced * 65536) % longint'(n));
  endfunction

  // Expected markers
  function automatic void expect_mark(input longint g, input bit start, input bit finish,
                                      input bit abort_win, input bit land, input bit first,
                                      input int n);
    mark_t mark;
    mark.g         = g;
    mark.start     = start;
    mark.finish    = finish;
    mark.abort_win = abort_win;
    mark.land      = land;
    mark.first     = first;
    if (first) begin
      epoch_model++;
    end
    mark.epoch = start ? epoch_model : 0;
    mark.n     = start ? n : 0;
    mark.sweep = start ? sweep_model : 0;
    want.push_back(mark);
  endfunction

  function automatic void check_marks(input string step);
    if (seen.size() != want.size()) begin
      foreach (seen[index]) begin
        $display("tb_regs %s: seen g=%0d s=%0d f=%0d a=%0d l=%0d", name, seen[index].g,
                 seen[index].start, seen[index].finish, seen[index].abort_win, seen[index].land);
      end
      foreach (want[index]) begin
        $display("tb_regs %s: want g=%0d s=%0d f=%0d a=%0d l=%0d", name, want[index].g,
                 want[index].start, want[index].finish, want[index].abort_win, want[index].land);
      end
      $fatal(1, "tb_regs %s: %s: %0d markers seen, %0d expected", name, step, seen.size(),
             want.size());
    end
    foreach (want[index]) begin
      check(
          seen[index].g == want[index].g && seen[index].start == want[index].start
            && seen[index].finish == want[index].finish
            && seen[index].abort_win == want[index].abort_win
            && seen[index].land == want[index].land,
          $sformatf(
          "%s: marker %0d at index %0d (expected %0d, s%0d f%0d a%0d l%0d)",
          step,
          index,
          seen[index].g,
          want[index].g,
          want[index].start,
          want[index].finish,
          want[index].abort_win,
          want[index].land
          ));
      if (want[index].start) begin
        check(seen[index].first == want[index].first, $sformatf(
              "%s: first-of-epoch at %0d", step, want[index].g));
        check_value($sformatf("%s: epoch at %0d", step, want[index].g), seen[index].epoch,
                    want[index].epoch);
        check_value($sformatf("%s: N at %0d", step, want[index].g), seen[index].n, want[index].n);
        check_value($sformatf("%s: sweep index at %0d", step, want[index].g), seen[index].sweep,
                    want[index].sweep);
      end
    end
    seen.delete();
    want.delete();
  endfunction

  // Drive just after the clock edge so the design samples nothing in the same step
  task automatic step();
    @(posedge clk);
    #(DRIVE_SKEW);
  endtask

  // APB master
  task automatic apb(input bit write, input logic [15:0] address, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] rdata, output bit error,
                     output longint done_cycle);
    int waits;
    apb_req_t request;
    request = '{
        psel: 1'b1,
        penable: 1'b0,
        pwrite: write,
        paddr: address,
        pwdata: data,
        pstrb: write ? strobe : 4'h0,
        pprot: 3'd0
    };
    apb_req = request;
    step();
    request.penable = 1'b1;
    apb_req = request;
    waits = 0;
    forever begin
      @(negedge clk);
      if (apb_rsp.pready === 1'b1) begin
        break;
      end
      waits++;
      check(waits < 20000, $sformatf("access to 0x%04h never completed", address));
      step();
    end
    check(!$isunknown({apb_rsp.prdata, apb_rsp.pslverr}),
          $sformatf("access to 0x%04h completed with unknown data or error", address));
    rdata      = apb_rsp.prdata;
    error      = apb_rsp.pslverr;
    done_cycle = cyc;
    step();
    apb_req = '0;
  endtask

  task automatic write_ok(input logic [15:0] address, input logic [31:0] data);
    logic [31:0] rdata;
    bit error;
    longint done_cycle;
    apb(1'b1, address, data, 4'hF, rdata, error, done_cycle);
    check(!error, $sformatf("write of 0x%0h to 0x%04h rejected", data, address));
  endtask

  task automatic write_at(input longint cycle, input logic [15:0] address, input logic [31:0] data,
                          output bit error);
    logic [31:0] rdata;
    longint done_cycle;
    goto_cycle(cycle - 1);
    apb(1'b1, address, data, 4'hF, rdata, error, done_cycle);
    check_value($sformatf("access cycle of 0x%04h", address), done_cycle, cycle);
  endtask

  task automatic read(input logic [15:0] address, output logic [31:0] data);
    bit error;
    longint done_cycle;
    apb(1'b0, address, 32'h0, 4'h0, data, error, done_cycle);
    check(!error, $sformatf("read of 0x%04h rejected", address));
  endtask

  task automatic read_expect(input logic [15:0] address, input logic [31:0] expected);
    logic [31:0] data;
    read(address, data);
    check_value($sformatf("register 0x%04h", address), longint'(data), longint'(expected));
  endtask

  // Expect one error bit, then clear it
  task automatic expect_reject(input bit write, input logic [15:0] address, input logic [31:0] data,
                               input logic [3:0] strobe, input int unsigned error_bit);
    logic [31:0] rdata;
    bit error;
    longint done_cycle;
    apb(write, address, data, strobe, rdata, error, done_cycle);
    check(error, $sformatf("access to 0x%04h with 0x%0h accepted", address, data));
    check_value($sformatf("read data of rejected 0x%04h", address), longint'(rdata), 0);
    read_expect(ERROR, 32'(1) << error_bit);
    write_ok(ERROR, 32'(1) << error_bit);
    read_expect(ERROR, 32'h0);
  endtask

  // Return at the clock edge that begins the given cycle
  task automatic goto_cycle(input longint cycle);
    @(negedge clk);
    check(cyc < cycle, $sformatf("cycle %0d already passed", cycle));
    while (cyc < cycle - 1) begin
      @(negedge clk);
    end
    step();
  endtask

  // Wait until the markers of index g are recorded
  task automatic wait_index(input longint g);
    while (cyc < 2 * g + 2) begin
      step();
    end
  endtask

  function automatic void forget();
    seen.delete();
    want.delete();
    writes.delete();
    ready_rise.delete();
    landed_at.delete();
    settled_at.delete();
    fe_seen.delete();
    headroom_seen.delete();
    delay_writes.delete();
    epoch_model = 0;
    sweep_model = 0;
    epoch_seen  = 0;
    count_jump  = 0;
    track_landed_at.delete();
    cancel_at.delete();
    stage_cancel_at.delete();
    track_pass_cycles = 0;
    host_pass_cycles = 0;
    mode_changed_at = -1;
    hold_rose_at = -1;
    track_status.request = 1'b0;
    track_status.in_flight = 1'b0;
    track_status.lockout = 1'b0;
    track_status.outliers = '0;
    track_status.reacquires = '0;
    track_status.bound_hits = '0;
    region_accesses = 0;
    pass_reads = 0;
    region_busy_until = -1;
    region_latency = 1;
    for (int tone = 0; tone < TONES; tone++) begin
      decided[tone] = 0;
      for (int word = 0; word < 4; word++) begin
        region_word[tone][word] = 32'h0;
        capture_word[tone][word] = 32'h0;
      end
    end
    capture_accesses = 0;
    capture_busy_until = -1;
    capture_latency = 1;
    capture_at_start.delete();
    capture_changed_at.delete();
    excite_changed_at.delete();
    plan_enable = 1'b0;
    plan_seed = 32'd1;
    capture_status.triggers = '0;
    capture_status.truncated = '0;
    capture_status.aborted = '0;
    event_status = '0;
    delay_model = DELAY_RESET;
    for (int bank = 0; bank < 2; bank++) begin
      for (int tone = 0; tone < TONES; tone++) begin
        table_model[bank][tone] = '{w: 0, offset: 0, amp: 0, enable: 1'b0};
      end
    end
  endfunction

  // Reset with an access held across it, which must complete in cycle 0
  task automatic reset_with_access(input bit write, input logic [15:0] address,
                                   input logic [31:0] data, output logic [31:0] rdata,
                                   output bit error);
    @(negedge clk);
    rst_n = 1'b0;
    forget();
    step();
    apb_req = '{
        psel: 1'b1,
        penable: 1'b0,
        pwrite: write,
        paddr: address,
        pwdata: data,
        pstrb: write ? 4'hF : 4'h0,
        pprot: 3'd0
    };
    step();
    apb_req = '{
        psel: 1'b1,
        penable: 1'b1,
        pwrite: write,
        paddr: address,
        pwdata: data,
        pstrb: write ? 4'hF : 4'h0,
        pprot: 3'd0
    };
    for (int wait_cycle = 0; wait_cycle < 3; wait_cycle++) begin
      @(negedge clk);
      check(apb_rsp.pready === 1'b0, "pready in reset");
      step();
    end
    rst_n = 1'b1;
    @(negedge clk);
    check(cyc == 0, "first cycle after reset");
    check(apb_rsp.pready === 1'b1, "access in the first cycle after reset");
    check(!$isunknown({apb_rsp.prdata, apb_rsp.pslverr}), "unknown data or error in the first cycle after reset");
    rdata = apb_rsp.prdata;
    error = apb_rsp.pslverr;
    step();
    apb_req = '0;
  endtask

  task automatic reset_plain();
    logic [31:0] rdata;
    bit error;
    reset_with_access(1'b0, ID, 32'h0, rdata, error);
    check(!error && rdata == 32'h5442_4D58, "ID in the first cycle");
  endtask

  // Table access
  function automatic logic [15:0] entry_address(input int bank, input int tone, input int word);
    return TABLE_BASE + 16'(bank * 16'h2000) + 16'(tone * 8) + 16'(word * 4);
  endfunction

  task automatic write_entry(input int bank, input int tone, input entry_t entry);
    write_ok(entry_address(bank, tone, 0), {16'(entry.offset), 16'(entry.w)});
    write_ok(entry_address(bank, tone, 1), {27'h7FF_FFFF, entry.enable, 1'b1, 3'(entry.amp)});
    table_model[bank][tone] = entry;
  endtask

  task automatic check_entry(input int bank, input int tone);
    entry_t entry;
    entry = table_model[bank][tone];
    read_expect(entry_address(bank, tone, 0), {16'(entry.offset), 16'(entry.w)});
    read_expect(entry_address(bank, tone, 1), {27'h0, entry.enable, 1'b0, 3'(entry.amp)});
  endtask

  function automatic entry_t random_entry();
    entry_t entry;
    entry.w      = int'($urandom_range(0, 65535));
    entry.offset = int'($urandom_range(0, 65535));
    entry.amp    = int'($urandom_range(0, 7));
    entry.enable = 1'($urandom_range(0, 1));
    return entry;
  endfunction

  // Pulse one event for one cycle
  task automatic pulse_event(input int unsigned index);
    events = events_t'(7'(1) << (COUNTERS - 1 - index));
    step();
    events = '0;
  endtask

  // Offset of a tone with the dither of the plan in the test model
  function automatic int planned_offset(input int offset, input int tone);
    logic [31:0] state;
    if (!plan_enable) begin
      return offset;
    end
    state = plan_seed;
    for (int step_index = 0; step_index <= tone; step_index++) begin
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
    end
    return (offset + int'(state[31:16])) % 65536;
  endfunction

  // Staging checks
  task automatic check_staging(input string step, input longint commit_cycle, input int bank,
                               input int n);
    longint stage_start;
    longint ready_cycle;
    stage_start = (commit_cycle + 1 > TONES) ? commit_cycle + 1 : TONES;
    ready_cycle = stage_start + TONES + PIPE_TAIL;
    while (cyc < ready_cycle + 2) begin
      @(negedge clk);
    end
    check(ready_rise.size() == 1, $sformatf("%s: one rise of change_ready", step));
    check_value($sformatf("%s: change_ready cycle", step), ready_rise[0], ready_cycle);
    check(time_req.change_ready, $sformatf("%s: change_ready held", step));
    check_value($sformatf("%s: staging writes", step), writes.size(), TONES);
    foreach (writes[index]) begin
      entry_t entry;
      entry = table_model[bank][index];
      check_value($sformatf("%s: tone order", step), writes[index].tone, index);
      check_value($sformatf("%s: wq of tone %0d (w %0d, N %0d)", step, index, entry.w, n),
                  writes[index].wq, split_q(entry.w, n));
      check_value($sformatf("%s: wr of tone %0d (w %0d, N %0d)", step, index, entry.w, n),
                  writes[index].wr, split_r(entry.w, n));
      check_value($sformatf("%s: offset of tone %0d", step, index), writes[index].offset,
                  planned_offset(entry.offset, index));
      check_value($sformatf("%s: amplitude of tone %0d", step, index), writes[index].amp,
                  entry.amp);
      check_value($sformatf("%s: enable of tone %0d", step, index), writes[index].enable,
                  entry.enable);
      check(writes[index].cycle + LANES_LEAD <= ready_cycle, "staging write too late");
      if (index > 0) begin
        check_value("staging write spacing", writes[index].cycle - writes[index-1].cycle, 1);
      end
    end
    writes.delete();
    ready_rise.delete();
  endtask

  task automatic check_lanes(input string step, input int bank, input int n);
    for (int tone = 0; tone < TONES; tone++) begin
      entry_t entry;
      entry = table_model[bank][tone];
      check(active[tone].wq == split_q(entry.w, n) && active[tone].wr == split_r(entry.w, n
            ) && active[tone].offset == planned_offset(entry.offset, tone)
            && active[tone].amp == entry.amp &&
                active[tone].enable == entry.enable,
            $sformatf("%s: lane parameters of tone %0d", step, tone));
    end
  endtask

  // Register reset values, and the first-cycle access
  task automatic test_reset_values();
    logic [31:0] rdata;
    bit error;
    longint done_cycle;
    $display("tb_regs %s: reset values", name);
    reset_with_access(1'b0, STATUS, 32'h0, rdata, error);
    check(!error, "STATUS read in cycle 0");
    check_value("STATUS in cycle 0", longint'(rdata), 32'h24);
    read_expect(ID, 32'h5442_4D58);
    read_expect(CONFIG, {8'd8, 8'd16, 16'(TONES)});
    read_expect(CONTROL, 0);
    read_expect(ERROR, 0);
    read_expect(N_NEXT, 65520);
    read_expect(N_ACTIVE, 65520);
    read_expect(N_PENDING, 65520);
    read_expect(COMMIT, 0);
    read_expect(EPOCH, 0);
    read_expect(DELAY, 44);
    read_expect(HEADROOM, 4);
    read_expect(FE_CONTROL, 0);
    read_expect(IQ_GAIN, 16384);
    read_expect(IQ_PHASE, 0);
    read_expect(DC_RE, fe_status.dc_re);
    read_expect(DC_IM, fe_status.dc_im);
    for (int index = 0; index < COUNTERS; index++) begin
      read_expect(COUNTER_BASE + 16'(4 * index), 0);
    end
    apb(1'b0, COUNT_LO, 0, 0, rdata, error, done_cycle);
    check(!error, "COUNT_LO read");
    check_value("COUNT_LO", longint'(rdata), 4 * done_cycle);
    read_expect(COUNT_HI, 0);
    check(tone_cfg.n_pending == 16'(65520) && tone_cfg.delay == 8'd44 && !tone_cfg.delay_wr,
          "tone settings after reset");
    check(headroom == 3'd4, "headroom after reset");
    check(
        fe_cfg.input_sel == INPUT_ADC && !fe_cfg.dc_enable && !fe_cfg.dc_freeze
          && fe_cfg.dc_shift == 0 && !fe_cfg.iq_enable && fe_cfg.iq_gain == 16'sd16384
          && fe_cfg.iq_phase == 0,
        "front end settings after reset");
    check(time_req.delay == 8'd44 && !time_req.change_ready, "sequencer request after reset");
    goto_cycle(TONES + 2);
    read_expect(STATUS, 32'h04);
  endtask

  // The channel sum takes the shift of generator index g in the second cycle of g + 8
  task automatic check_headroom(input string label, input longint index, input int old_value,
                                input int new_value);
    while (cyc < 2 * (index + HEADROOM_LAG) + 2) begin
      step();
    end
    check(headroom_seen.exists(index - 1) && headroom_seen.exists(index),
          $sformatf("%s: headroom seen", label));
    check_value($sformatf("%s: headroom for index %0d", label, index - 1),
                longint'(headroom_seen[index-1]), longint'(old_value));
    check_value($sformatf("%s: headroom for index %0d", label, index),
                longint'(headroom_seen[index]), longint'(new_value));
  endtask

  // The front end takes the settings of channel sample m in its first cycle
  task automatic check_front_end(input string label, input longint sample, input fe_cfg_t old_value,
                                 input fe_cfg_t new_value);
    while (cyc < 2 * sample + 1) begin
      step();
    end
    check(fe_seen.exists(sample - 1) && fe_seen.exists(sample),
          $sformatf("%s: front end seen", label));
    check(fe_seen[sample-1] == old_value,
          $sformatf("%s: front end before channel sample %0d", label, sample));
    check(fe_seen[sample] == new_value,
          $sformatf("%s: front end at channel sample %0d", label, sample));
  endtask

  // Read and write behaviour
  task automatic test_read_write();
    logic [31:0] rdata;
    bit error;
    longint done_cycle;
    $display("tb_regs %s: read and write", name);
    write_ok(N_NEXT, 1024);
    read_expect(N_NEXT, 1024);
    write_ok(N_NEXT, 65534);
    read_expect(N_NEXT, 65534);
    read_expect(N_PENDING, 65520);

    delay_model = 28;
    write_ok(DELAY, 28);
    read_expect(DELAY, 28);
    delay_model = 255;
    write_ok(DELAY, 255);
    read_expect(DELAY, 255);
    check_value("delay write pulses", delay_writes.size(), 2);
    check(time_req.delay == 8'd255, "delay to the sequencer");
    delay_model = 44;
    write_ok(DELAY, 44);
    step();
    check_value("delay write pulses", delay_writes.size(), 3);
    delay_writes.delete();

    apb(1'b1, HEADROOM, 32'hFFFF_FFFF, 4'hF, rdata, error, done_cycle);
    check(!error, "headroom write");
    check_headroom("idle headroom write", done_cycle / 2 + 1, 4, 7);
    read_expect(HEADROOM, 7);
    apb(1'b1, HEADROOM, 2, 4'hF, rdata, error, done_cycle);
    check_headroom("idle headroom write", done_cycle / 2 + 1, 7, 2);
    read_expect(HEADROOM, 2);

    write_ok(FE_CONTROL, 32'h0000_1F32);
    read_expect(FE_CONTROL, 32'h0000_1F32);
    check(
        fe_cfg.input_sel == INPUT_SUM && fe_cfg.dc_enable && fe_cfg.dc_freeze
          && fe_cfg.dc_shift == 4'hF && fe_cfg.iq_enable,
        "front end fields");
    write_ok(FE_CONTROL, 32'hFFFF_E0C1);
    read_expect(FE_CONTROL, 32'h0000_0001);
    check(fe_cfg.input_sel == INPUT_LOOPBACK && !fe_cfg.dc_enable && !fe_cfg.iq_enable,
          "front end fields");

    write_ok(IQ_GAIN, 32'hFFFF_8001);
    read_expect(IQ_GAIN, 32'h0000_8001);
    check(fe_cfg.iq_gain == -16'sd32767, "gain output");
    write_ok(IQ_PHASE, 32'h0000_7FFF);
    read_expect(IQ_PHASE, 32'h0000_7FFF);
    check(fe_cfg.iq_phase == 16'sd32767, "phase output");

    write_ok(CONTROL, 0);
    write_ok(CONTROL, STOP);
    read_expect(STATUS, 32'h04);
    check_marks("stop while idle");
  endtask

  // Every rejected request
  task automatic test_errors();
    logic [31:0] rdata;
    bit error;
    longint done_cycle;
    $display("tb_regs %s: rejected requests", name);
    write_ok(N_NEXT, 2048);
    expect_reject(1'b1, N_NEXT, 1022, 4'hF, E_N_ILLEGAL);
    expect_reject(1'b1, N_NEXT, 1025, 4'hF, E_N_ILLEGAL);
    expect_reject(1'b1, N_NEXT, 0, 4'hF, E_N_ILLEGAL);
    expect_reject(1'b1, N_NEXT, 65535, 4'hF, E_N_ILLEGAL);
    expect_reject(1'b1, N_NEXT, 65536 + 2048, 4'hF, E_N_ILLEGAL);
    read_expect(N_NEXT, 2048);
    write_ok(N_NEXT, 1024);

    expect_reject(1'b1, COMMIT, 0, 4'hF, E_VALUE);
    expect_reject(1'b1, COMMIT, 8, 4'hF, E_VALUE);
    expect_reject(1'b1, COMMIT, 32'hFFFF_FFF8, 4'hF, E_VALUE);
    expect_reject(1'b1, CONTROL, START | STOP, 4'hF, E_VALUE);
    read_expect(STATUS, 32'h04);

    expect_reject(1'b1, DELAY, 27, 4'hF, E_DELAY);
    expect_reject(1'b1, DELAY, 256, 4'hF, E_DELAY);
    expect_reject(1'b1, DELAY, 0, 4'hF, E_DELAY);
    read_expect(DELAY, 44);
    check_value("delay pulses after rejections", delay_writes.size(), 0);

    write_ok(FE_CONTROL, 32'h10);
    expect_reject(1'b1, FE_CONTROL, 32'h3, 4'hF, E_VALUE);
    read_expect(FE_CONTROL, 32'h10);

    expect_reject(1'b0, 16'h004C, 0, 4'h0, E_ADDRESS);
    expect_reject(1'b0, 16'h007C, 0, 4'h0, E_ADDRESS);
    expect_reject(1'b0, 16'h009C, 0, 4'h0, E_ADDRESS);
    expect_reject(1'b0, 16'h00A0, 0, 4'h0, E_ADDRESS);
    expect_reject(1'b0, 16'h00D8, 0, 4'h0, E_ADDRESS);
    expect_reject(1'b1, 16'h00DC, 1, 4'hF, E_ADDRESS);
    if (TONES < 1024) begin
      expect_reject(1'b0, 16'h7FFC, 0, 4'h0, E_ADDRESS);
    end
    expect_reject(1'b0, 16'h0002, 0, 4'h0, E_ADDRESS);
    expect_reject(1'b0, 16'h8001, 0, 4'h0, E_ADDRESS);
    expect_reject(1'b0, 16'hC002, 0, 4'h0, E_ADDRESS);
    expect_reject(1'b1, 16'hC00C, 0, 4'hF, E_ADDRESS);
    expect_reject(1'b0, 16'h0294, 0, 4'h0, E_ADDRESS);
    if (TONES < 1024) begin
      expect_reject(1'b0, entry_address(0, TONES, 0), 0, 4'h0, E_ADDRESS);
      expect_reject(1'b0, entry_address(1, TONES, 1), 0, 4'h0, E_ADDRESS);
      expect_reject(1'b1, entry_address(1, TONES, 0), 0, 4'hF, E_ADDRESS);
      expect_reject(1'b0, REGION_BASE + 16'(16 * TONES) + 16'd8, 0, 4'h0, E_ADDRESS);
    end
    expect_reject(1'b1, ID, 1, 4'hF, E_ADDRESS);
    expect_reject(1'b1, CONFIG, 1, 4'hF, E_ADDRESS);
    expect_reject(1'b1, STATUS, 1, 4'hF, E_ADDRESS);
    expect_reject(1'b1, N_ACTIVE, 2048, 4'hF, E_ADDRESS);
    expect_reject(1'b1, N_PENDING, 2048, 4'hF, E_ADDRESS);
    expect_reject(1'b1, EPOCH, 1, 4'hF, E_ADDRESS);
    expect_reject(1'b1, DC_RE, 1, 4'hF, E_ADDRESS);
    expect_reject(1'b1, DC_IM, 1, 4'hF, E_ADDRESS);
    expect_reject(1'b1, COUNT_LO, 1, 4'hF, E_ADDRESS);
    expect_reject(1'b1, COUNT_HI, 1, 4'hF, E_ADDRESS);
    expect_reject(1'b1, 16'h02FC, 1, 4'hF, E_ADDRESS);
    expect_reject(1'b1, N_NEXT, 4096, 4'h7, E_ADDRESS);
    expect_reject(1'b1, HEADROOM, 1, 4'h0, E_ADDRESS);
    read_expect(N_NEXT, 1024);
    read_expect(HEADROOM, 2);

    expect_reject(1'b1, entry_address(0, 0, 0), 32'h1234, 4'hF, E_TABLE);
    expect_reject(1'b1, entry_address(0, 1, 1), 32'h13, 4'hF, E_TABLE);
    check_entry(0, 0);
    check_entry(0, 1);

    // Keep the sticky bits together until cleared one by one
    apb(1'b1, N_NEXT, 3, 4'hF, rdata, error, done_cycle);
    check(error, "illegal N accepted");
    apb(1'b0, 16'h0380, 0, 4'h0, rdata, error, done_cycle);
    check(error, "unmapped read accepted");
    read_expect(ERROR, 32'h41);
    write_ok(ERROR, 32'h40);
    read_expect(ERROR, 32'h01);
    write_ok(ERROR, 32'hFFFF_FFFF);
    read_expect(ERROR, 32'h00);
  endtask

  // Event counters
  task automatic test_counters();
    logic [31:0] rdata;
    bit error;
    longint done_cycle;
    $display("tb_regs %s: counters", name);
    for (int index = 0; index < COUNTERS; index++) begin
      repeat (index + 1) begin
        pulse_event(index);
      end
    end
    for (int index = 0; index < COUNTERS; index++) begin
      read_expect(COUNTER_BASE + 16'(4 * index), index + 1);
    end
    events = '1;
    step();
    events = '0;
    for (int index = 0; index < COUNTERS; index++) begin
      read_expect(COUNTER_BASE + 16'(4 * index), index + 2);
    end

    // Clear with and without an event in the clearing cycle
    write_ok(COUNTER_BASE, 32'hDEAD_BEEF);
    read_expect(COUNTER_BASE, 0);
    fork
      apb(1'b1, COUNTER_BASE + 16'd4, 0, 4'hF, rdata, error, done_cycle);
      begin
        step();
        events = '{synth_clip: 1'b1, frame: 1'b1, default: 1'b0};
        step();
        events = '0;
      end
    join
    check(!error, "counter clear");
    read_expect(COUNTER_BASE + 16'd4, 1);
    read_expect(COUNTER_BASE + 16'd20, 8);

    // Saturate
    @(negedge clk);
    u_regs.u_main.u_counters.counter[2] = 32'hFFFF_FFFD;
    step();
    repeat (4) begin
      pulse_event(2);
    end
    read_expect(COUNTER_BASE + 16'd8, 32'hFFFF_FFFF);
    write_ok(COUNTER_BASE + 16'd8, 0);
    read_expect(COUNTER_BASE + 16'd8, 0);
  endtask

  // Table accesses, with waits for the clear pass
  task automatic test_table();
    logic [31:0] rdata;
    bit error;
    longint done_cycle;
    entry_t entry;
    entry_t other;
    $display("tb_regs %s: tone table", name);
    reset_with_access(1'b1, entry_address(1, 3, 0), 32'hA5A5_1234, rdata, error);
    check(!error, "word 0 write in cycle 0");
    apb(1'b1, entry_address(1, 3, 1), 32'h13, 4'hF, rdata, error, done_cycle);
    check(!error, "word 1 write during the clear pass");
    check_value("word 1 write after the clear pass", done_cycle, TONES);
    table_model[1][3] = '{w: 16'h1234, offset: 16'hA5A5, amp: 3, enable: 1'b1};
    check_entry(1, 3);

    reset_plain();
    apb(1'b0, entry_address(1, 3, 0), 0, 0, rdata, error, done_cycle);
    check(!error, "read during the clear pass");
    check_value("cleared entry", longint'(rdata), 0);
    check_value("read after the clear pass", done_cycle, TONES + 2);

    for (int tone = 0; tone < TONES; tone++) begin
      write_entry(1, tone, random_entry());
    end
    for (int tone = 0; tone < TONES; tone++) begin
      check_entry(1, tone);
      check_entry(0, tone);
    end
    entry = random_entry();
    write_entry(1, TONES - 1, entry);
    check_entry(1, TONES - 1);

    // Leave the held word alone while the idle bus shows a word 0 write
    entry = random_entry();
    write_ok(entry_address(1, 5, 0), {16'(entry.offset), 16'(entry.w)});
    apb_req = '{
        psel: 1'b0,
        penable: 1'b0,
        pwrite: 1'b1,
        paddr: entry_address(1, 5, 0),
        pwdata: ~{16'(entry.offset), 16'(entry.w)},
        pstrb: 4'hF,
        pprot: 3'd0
    };
    repeat (4) step();
    apb_req = '0;
    write_ok(entry_address(1, 5, 1), {27'h7FF_FFFF, entry.enable, 1'b1, 3'(entry.amp)});
    table_model[1][5] = entry;
    check_entry(1, 5);

    // Keep the held word across other accesses between the two words
    entry = random_entry();
    other = random_entry();
    write_ok(entry_address(1, 9, 0), {16'(entry.offset), 16'(entry.w)});
    read_expect(CONFIG, {8'd8, 8'd16, 16'(TONES)});
    write_ok(N_NEXT, 1040);
    read_expect(N_NEXT, 1040);
    check_entry(1, 5);
    check_entry(0, 9);
    expect_reject(1'b1, entry_address(0, 9, 0), ~{16'(entry.offset), 16'(entry.w)}, 4'hF, E_TABLE);

    // Write a second entry from the same held word
    write_ok(entry_address(1, 7, 1), {27'h0, other.enable, 1'b0, 3'(other.amp)});
    table_model[1][7] = '{w: entry.w, offset: entry.offset, amp: other.amp, enable: other.enable};
    read_expect(HEADROOM, 4);
    write_ok(entry_address(1, 9, 1), {27'h7FF_FFFF, entry.enable, 1'b1, 3'(entry.amp)});
    table_model[1][9] = entry;
    check_entry(1, 9);
    check_entry(1, 7);
  endtask

  // Commit and stage, then land at a start from idle
  task automatic test_staging();
    logic [31:0] rdata;
    bit error;
    longint done_cycle;
    longint commit_cycle;
    longint stage_start;
    longint start_index;
    int n;
    int mode;
    int bank;
    $display("tb_regs %s: staging passes", name);

    // Commit during the clear pass
    reset_with_access(1'b1, COMMIT, NEW_N, rdata, error);
    check(!error, "commit in cycle 0");
    read_expect(STATUS, 32'h13C);
    check_staging("commit in cycle 0", 0, 0, 65520);

    for (int step = 0; step < STAGING_CASES; step++) begin
      reset_plain();
      for (int tone = 0; tone < TONES; tone++) begin
        write_entry(1, tone, random_entry());
      end
      case (step)
        0: n = 1024;
        1: n = 65534;
        default: n = 2 * int'($urandom_range(512, 32767));
      endcase
      mode = (step == 2) ? 1 : (step == 3) ? 2 : 3;
      write_ok(N_NEXT, n);
      apb(1'b1, COMMIT, mode, 4'hF, rdata, error, done_cycle);
      check(!error, "commit");
      commit_cycle = done_cycle;
      stage_start  = commit_cycle + 1;
      if (mode == 1) begin
        n = 65520;
      end
      bank = mode & 1;

      // Meet the pass on both banks
      write_ok(N_NEXT, 4096);
      expect_reject(1'b1, COMMIT, NEW_N, 4'hF, E_COMMIT);
      read_expect(N_PENDING, n);
      read_expect(STATUS, 32'h1C | (32'(mode) << 7));
      if (bank == 1) begin
        expect_reject(1'b1, entry_address(1, 0, 1), 32'h10, 4'hF, E_TABLE);
        apb(1'b0, entry_address(0, 0, 0), 0, 0, rdata, error, done_cycle);
        check(!error && done_cycle < stage_start + TONES, "read of the other bank waited");
        apb(1'b0, entry_address(1, 0, 0), 0, 0, rdata, error, done_cycle);
        check(!error, "read of the staged bank");
        check_value("read of the staged bank waits for the pass", done_cycle,
                    stage_start + TONES + 2);
      end else begin
        apb(1'b1, entry_address(1, 2, 0), 32'h0, 4'hF, rdata, error, done_cycle);
        check(!error, "word 0 write to the shadow bank during staging");
        apb(1'b1, entry_address(1, 2, 1), 32'h0, 4'hF, rdata, error, done_cycle);
        check(!error && done_cycle < stage_start + TONES, "shadow write during staging waited");
        table_model[1][2] = '{w: 0, offset: 0, amp: 0, enable: 1'b0};
        apb(1'b0, entry_address(0, 1, 1), 0, 0, rdata, error, done_cycle);
        check_value("read of the staged bank waits for the pass", done_cycle,
                    stage_start + TONES + 2);
      end
      check_staging($sformatf("staging case %0d", step), commit_cycle, bank, n);
      read_expect(STATUS, 32'h0C | (32'(mode) << 7));

      // Land at a start from idle
      apb(1'b1, CONTROL, START, 4'hF, rdata, error, done_cycle);
      check(!error, "start");
      start_index = done_cycle / 2 + 4;
      wait_index(start_index);
      expect_mark(start_index, 1, 0, 0, 1, 1, n);
      check_marks("landing at a start from idle");
      check_value("landed pulses", landed_at.size(), 1);
      check_value("landed cycle", landed_at[0], 2 * start_index - 1);
      landed_at.delete();
      check_lanes("landing at a start from idle", bank, n);
      read_expect(N_ACTIVE, n);
      read_expect(EPOCH, 1);
      read_expect(STATUS, 32'h01 | (32'(bank) << 6));
      read_expect(N_PENDING, n);
      check(!time_req.change_ready, "change_ready after landing");
    end
  endtask

  // Normal boundaries of a running sequence up to, not including, the given index
  function automatic longint expect_boundaries(input longint first, input longint window,
                                               input longint limit);
    longint boundary;
    boundary = first + window;
    while (boundary < limit) begin
      expect_mark(boundary, 1, 1, 0, 0, 0, int'(window));
      boundary += window;
    end
    return boundary;
  endfunction

  // First boundary whose landing commit is still ahead
  function automatic longint boundary_ahead(input longint first, input longint window,
                                            input longint offset);
    longint boundary;
    boundary = first + window;
    while (2 * (boundary - 4) + offset - TONES - PIPE_TAIL - 1 < cyc + 8) begin
      boundary += window;
    end
    return boundary;
  endfunction

  // Window sequencing
  task automatic test_sequencer();
    logic [31:0] rdata;
    bit error;
    longint done_cycle;
    longint first;
    longint window;
    longint boundary;
    longint commit_cycle;
    int delay;
    $display("tb_regs %s: window sequencing", name);
    delay = DELAY_RESET;

    // First start right after reset is deferred to index 64
    reset_with_access(1'b1, CONTROL, START, rdata, error);
    check(!error, "start in cycle 0");
    read_expect(STATUS, 32'h21);
    wait_index(FIRST_START + 1);
    expect_mark(FIRST_START, 1, 0, 0, 0, 1, 65520);
    check_marks("deferred first start");
    write_at(2 * (FIRST_START + delay + 2) + 1, CONTROL, START, error);
    check(error, "start while the first marker is in flight");
    write_ok(ERROR, '1);

    // Decision indices just below and just above index 64
    reset_plain();
    write_at(2 * (FIRST_START - 5) + 1, CONTROL, START, error);
    check(!error, "start deciding index 63");
    expect_mark(FIRST_START, 1, 0, 0, 0, 1, 65520);
    write_at(2 * (FIRST_START + delay + 2), CONTROL, START, error);
    check(error, "start while the deferred marker is in flight");
    apb(1'b1, CONTROL, START, 4'hF, rdata, error, done_cycle);
    check(!error, "start once the deferred marker left");
    check_value("restart after a deferred start", done_cycle, 2 * (FIRST_START + delay + 3));
    expect_mark(FIRST_START + delay + 3 + 4, 1, 0, 1, 0, 1, 65520);
    wait_index(FIRST_START + delay + 3 + 4);
    check_marks("start deciding index 63");
    write_ok(ERROR, '1);
    reset_plain();
    write_at(2 * (FIRST_START - 3), CONTROL, START, error);
    check(!error, "start deciding index 65");
    expect_mark(FIRST_START + 1, 1, 0, 0, 0, 1, 65520);
    wait_index(FIRST_START + 1);
    check_marks("start deciding index 65");

    // Reset in mid-operation
    reset_plain();
    read_expect(EPOCH, 0);
    read_expect(STATUS, 32'h24);
    for (int tone = 0; tone < 8; tone++) begin
      write_entry(1, tone, random_entry());
    end
    write_ok(N_NEXT, 1024);
    write_ok(COMMIT, NEW_N | SWAP);
    reset_plain();
    check(!time_req.change_ready && gen_ctl == '0, "sequencer after a reset");
    read_expect(N_ACTIVE, 65520);
    read_expect(N_PENDING, 65520);
    read_expect(N_NEXT, 65520);
    check_entry(1, 0);
    for (int tone = 0; tone < TONES; tone++) begin
      write_entry(1, tone, random_entry());
    end

    // Land N = 1024 with a swap at the first start
    write_ok(N_NEXT, 1024);
    apb(1'b1, COMMIT, NEW_N | SWAP, 4'hF, rdata, error, done_cycle);
    commit_cycle = done_cycle;
    check_staging("sequencer setup", commit_cycle, 1, 1024);
    window = 1024;
    apb(1'b1, CONTROL, START, 4'hF, rdata, error, done_cycle);
    check(!error, "start");
    first = done_cycle / 2 + 4;
    expect_mark(first, 1, 0, 0, 1, 1, 1024);
    expect_reject(1'b1, DELAY, 60, 4'hF, E_DELAY);

    // Start guard, then a restart inside the window
    write_at(2 * (first + delay + 2), CONTROL, START, error);
    check(error, "start with the marker in flight");
    apb(1'b1, CONTROL, START, 4'hF, rdata, error, done_cycle);
    check(!error, "start once the marker left");
    check_value("restart access cycle", done_cycle, 2 * (first + delay + 3));
    read_expect(ERROR, 32'h4);
    write_ok(ERROR, '1);
    first = first + delay + 3 + 4;
    expect_mark(first, 1, 0, 1, 0, 1, 1024);
    wait_index(first + 1);
    check_marks("restart inside a window");
    check_lanes("first landing", 1, 1024);
    read_expect(STATUS, 32'h41);

    // Restart on the boundary, decided in the second cycle
    boundary = first + window;
    write_at(2 * (first + delay + 2) + 1, CONTROL, START, error);
    check(error, "start in the last cycle of the guard");
    write_ok(ERROR, '1);
    write_at(2 * (boundary - 4) + 1, CONTROL, START, error);
    check(!error, "restart on the boundary");
    expect_mark(boundary, 1, 1, 0, 0, 1, 1024);
    first = boundary;
    wait_index(first + 1);
    check_marks("restart on the boundary");

    // Landing decided in either cycle of channel sample b - 4, or one cycle too late
    for (int tone = 0; tone < TONES; tone++) begin
      write_entry(0, tone, random_entry());
    end
    for (int late = 0; late < 3; late++) begin
      int n_new;
      int offset;
      n_new = (late == 1) ? 1040 : 1024;
      offset = late;
      boundary = boundary_ahead(first, window, offset);
      write_ok(N_NEXT, n_new);
      commit_cycle = 2 * (boundary - 4) + offset - TONES - PIPE_TAIL - 1;
      write_at(commit_cycle, COMMIT, NEW_N | ((late == 1) ? SWAP : 0), error);
      check(!error, "commit while running");
      write_ok(N_NEXT, 2048);
      if (late == 1) begin
        expect_reject(1'b1, entry_address(0, 0, 0), 32'h10, 4'hF, E_TABLE);
        expect_reject(1'b1, entry_address(1, 0, 0), 32'h10, 4'hF, E_TABLE);
      end
      check_staging($sformatf("landing case %0d", late), commit_cycle,
                    (late == 1) ? 0 : 1 - (late / 2), n_new);
      void'(expect_boundaries(first, window, boundary));
      if (late == 2) begin
        expect_mark(boundary, 1, 1, 0, 0, 0, int'(window));
        boundary += window;
      end
      expect_mark(boundary, 1, 1, 0, 1, 1, n_new);
      first  = boundary;
      window = n_new;
      wait_index(first + 1);
      check_marks($sformatf("landing case %0d", late));
      read_expect(N_ACTIVE, n_new);
      read_expect(EPOCH, 32'(epoch_model));
    end
    check_lanes("swap while running", 0, 1024);

    // Stop and a landing due at the same boundary
    boundary = boundary_ahead(first, window, 0);
    commit_cycle = 2 * (boundary - 4) - TONES - PIPE_TAIL - 1;
    write_ok(N_NEXT, 1040);
    write_at(commit_cycle, COMMIT, NEW_N, error);
    check(!error, "commit before the stop");
    write_at(2 * (boundary - 4) + 1, CONTROL, STOP, error);
    check(!error, "stop");
    read_expect(STATUS, 32'h10A);
    write_ok(CONTROL, STOP);
    expect_reject(1'b1, CONTROL, START, 4'hF, E_START);
    void'(expect_boundaries(first, window, boundary));
    expect_mark(boundary, 0, 1, 0, 0, 0, 0);
    wait_index(boundary + 1);
    check_marks("stop with a landing due");
    check_staging("change held across the stop", commit_cycle, 0, 1040);
    read_expect(STATUS, 32'h10A);
    write_at(2 * (boundary + delay + 2), CONTROL, START, error);
    check(error, "start in the last channel sample of stopping");
    apb(1'b1, CONTROL, START, 4'hF, rdata, error, done_cycle);
    check(!error, "start once stopped");
    check_value("first start after stopping", done_cycle, 2 * (boundary + delay + 3));
    write_ok(ERROR, '1);
    first  = boundary + delay + 3 + 4;
    window = 1040;
    expect_mark(first, 1, 0, 0, 1, 1, 1040);
    wait_index(first + window + 1);
    expect_mark(first + window, 1, 1, 0, 0, 0, 1040);
    check_marks("landing at the next start");
    first = first + window;
    read_expect(EPOCH, 32'(epoch_model));
    read_expect(N_ACTIVE, 1040);

    // Stop and read the state through stopping
    apb(1'b1, CONTROL, STOP, 4'hF, rdata, error, done_cycle);
    check(!error, "stop");
    boundary = first + window;
    while (boundary < done_cycle / 2 + 4) begin
      boundary += window;
    end
    void'(expect_boundaries(first, window, boundary));
    expect_mark(boundary, 0, 1, 0, 0, 0, 0);
    read_expect(STATUS, 32'h02);
    write_at(2 * (boundary + delay + 2) + 1, STATUS, 0, error);
    apb(1'b0, STATUS, 0, 0, rdata, error, done_cycle);
    check_value("STATUS read cycle", done_cycle, 2 * (boundary + delay + 3) + 1);
    check_value("STATUS once stopped", longint'(rdata), 32'h04);
    write_ok(ERROR, '1);
    check_marks("stop");

    // Start from idle with another delay
    delay_model = 100;
    write_ok(DELAY, 100);
    apb(1'b1, CONTROL, START, 4'hF, rdata, error, done_cycle);
    check(!error, "start");
    first = done_cycle / 2 + 4;
    expect_mark(first, 1, 0, 0, 0, 1, 1040);
    wait_index(first + 1);
    check_marks("start from idle");
    write_at(2 * (first + 100 + 2) + 1, CONTROL, START, error);
    check(error, "guard follows the delay");
    write_ok(ERROR, '1);
  endtask

  // First window start at or after an index, on a run of boundaries
  function automatic longint start_from(input longint first, input longint window,
                                        input longint index);
    longint boundary;
    boundary = first;
    while (boundary < index) begin
      boundary += window;
    end
    return boundary;
  endfunction

  // Expected word of a swept tone, reduced modulo N
  function automatic int swept_word(input int w, input longint offset, input int n);
    longint word;
    word = (longint'(w) + offset) % longint'(n);
    return int'((word < 0) ? word + n : word);
  endfunction

  // Check one sweep pass at the lanes
  task automatic check_sweep_pass(input string step, input longint ready_cycle, input int bank,
                                  input int n, input longint offset);
    entry_t entry;
    int word;
    while (cyc < ready_cycle + 2) begin
      @(negedge clk);
    end
    check_value($sformatf("%s: staging writes", step), writes.size(), TONES);
    foreach (writes[index]) begin
      entry = table_model[bank][index];
      word  = swept_word(entry.w, offset, n);
      check_value($sformatf("%s: tone order", step), writes[index].tone, index);
      check_value($sformatf("%s: wq of tone %0d (w %0d, offset %0d)", step, index, entry.w,
                            offset), writes[index].wq, split_q(word, n));
      check_value($sformatf("%s: wr of tone %0d (w %0d, offset %0d)", step, index, entry.w,
                            offset), writes[index].wr, split_r(word, n));
      check_value($sformatf("%s: offset of tone %0d", step, index), writes[index].offset,
                  planned_offset(entry.offset, index));
      check(writes[index].cycle + LANES_LEAD <= ready_cycle, "staging write too late");
    end
    writes.delete();
  endtask

  task automatic check_swept_lanes(input string step, input int bank, input int n,
                                   input longint offset);
    for (int tone = 0; tone < TONES; tone++) begin
      entry_t entry;
      int word;
      entry = table_model[bank][tone];
      word  = swept_word(entry.w, offset, n);
      check(active[tone].wq == split_q(word, n) && active[tone].wr == split_r(word, n)
              && active[tone].offset == planned_offset(entry.offset, tone)
              && active[tone].amp == entry.amp && active[tone].enable == entry.enable,
            $sformatf("%s: lane parameters of tone %0d", step, tone));
    end
  endtask

  // Bring up N = 1024 from bank 1 and start, returning the first start
  task automatic start_short_windows(input string step, output longint first);
    reset_plain();
    start_windows(step, first);
  endtask

  // Bring up N = 1024 from bank 1 and start, without a reset
  task automatic start_windows(input string step, output longint first);
    logic [31:0] rdata;
    bit error;
    longint done_cycle;
    for (int tone = 0; tone < TONES; tone++) begin
      write_entry(1, tone, random_entry());
    end
    write_ok(N_NEXT, 1024);
    apb(1'b1, COMMIT, NEW_N | SWAP, 4'hF, rdata, error, done_cycle);
    check(!error, $sformatf("%s: commit", step));
    check_staging(step, done_cycle, 1, 1024);
    apb(1'b1, CONTROL, START, 4'hF, rdata, error, done_cycle);
    check(!error, $sformatf("%s: start", step));
    first = done_cycle / 2 + 4;
    expect_mark(first, 1, 0, 0, 1, 1, 1024);
    wait_index(first + 1);
    landed_at.delete();
  endtask

  // Settings written while windows run
  task automatic test_settings();
    logic [31:0] rdata;
    bit error;
    longint done_cycle;
    longint first;
    longint landing;
    longint boundary;
    fe_cfg_t fe_old;
    fe_cfg_t fe_new;
    $display("tb_regs %s: settings while windows run", name);
    start_short_windows("settings setup", first);

    // Held while running, with a write in the last cycle fe_old the start joining
    apb(1'b1, HEADROOM, 6, 4'hF, rdata, error, done_cycle);
    check(!error, "headroom write while running");
    landing = start_from(first, 1024, done_cycle / 2 + 4);
    read_expect(HEADROOM, 6);
    read(STATUS, rdata);
    check(rdata[9], "settings pending fe_new a held write");
    check_value("headroom held", longint'(headroom), 4);
    fe_old = fe_cfg;
    fe_new = fe_cfg;
    fe_new.iq_gain = 16'sd1234;
    write_at(2 * landing - 1, IQ_GAIN, 1234, error);
    check(!error, "gain write in the last cycle fe_old the start");
    read(STATUS, rdata);
    check(!rdata[9], "settings pending fe_new the landing");
    check_value("settings landed", settled_at.size(), 1);
    check_value("settings landing cycle", settled_at[0], 2 * landing - 1);
    settled_at.delete();
    check_headroom("headroom landing", landing, 4, 6);
    check_front_end("gain landing", landing + DELAY_RESET - FE_LAG, fe_old, fe_new);
    void'(expect_boundaries(first, 1024, landing));
    expect_mark(landing, 1, 1, 0, 0, 1, 1024);

    // A write in the first cycle of a start waits for the next one
    fe_old = fe_cfg;
    fe_new = fe_cfg;
    fe_new.dc_enable = 1'b1;
    fe_new.dc_shift = 4'd4;
    fe_new.iq_enable = 1'b1;
    write_ok(FE_CONTROL, 32'h0000_1410);
    boundary = landing + 1024;
    read_expect(FE_CONTROL, 32'h0000_1410);
    check(fe_cfg == fe_old, "front end held while running");
    write_at(2 * boundary, IQ_PHASE, 32'hFFFF_FFB3, error);
    check(!error, "phase write in the first cycle of a start");
    read(STATUS, rdata);
    check(rdata[9], "settings pending fe_new a write at a start");
    check_front_end("control landing", boundary + DELAY_RESET - FE_LAG, fe_old, fe_new);
    expect_mark(boundary, 1, 1, 0, 0, 1, 1024);
    fe_old = fe_new;
    fe_new.iq_phase = -16'sd77;
    check_front_end("phase landing", boundary + 1024 + DELAY_RESET - FE_LAG, fe_old, fe_new);
    expect_mark(boundary + 1024, 1, 1, 0, 0, 1, 1024);
    check_value("settings landings", settled_at.size(), 2);
    check_value("settings landing at the next start", settled_at[1], 2 * (boundary + 1024) - 1);
    settled_at.delete();
    boundary += 1024;

    // A restart soon after a landing puts two landings in flight at the front end
    landing = boundary + 1024;
    fe_old = fe_cfg;
    fe_new = fe_cfg;
    fe_new.iq_gain = 16'sd20000;
    write_ok(IQ_GAIN, 20000);
    write_at(2 * (landing + 1), IQ_PHASE, 32'h0000_0321, error);
    check(!error, "phase write just after a landing");
    write_at(2 * (landing + 2) + 1, CONTROL, START, error);
    check(!error, "restart just after a landing");
    void'(expect_boundaries(boundary, 1024, landing));
    expect_mark(landing, 1, 1, 0, 0, 1, 1024);
    expect_mark(landing + 6, 1, 0, 1, 0, 1, 1024);
    check_front_end("first of two landings", landing + DELAY_RESET - FE_LAG, fe_old, fe_new);
    fe_old = fe_new;
    fe_new.iq_phase = 16'sd801;
    check_front_end("second of two landings", landing + 6 + DELAY_RESET - FE_LAG, fe_old, fe_new);
    check_value("settings landings around a restart", settled_at.size(), 2);
    check_value("settings landing before a restart", settled_at[0], 2 * landing - 1);
    check_value("settings landing at a restart", settled_at[1], 2 * (landing + 6) - 1);
    settled_at.delete();
    boundary = landing + 6;

    // Held across a stop, joined while idle, landed at the next start
    write_ok(HEADROOM, 1);
    apb(1'b1, CONTROL, STOP, 4'hF, rdata, error, done_cycle);
    check(!error, "stop with settings pending");
    landing = start_from(boundary, 1024, done_cycle / 2 + 4);
    void'(expect_boundaries(boundary, 1024, landing));
    boundary = landing;
    expect_mark(boundary, 0, 1, 0, 0, 0, 0);
    wait_index(boundary + DELAY_RESET + 4);
    read(STATUS, rdata);
    check_value("state fe_new the stop", longint'(rdata[1:0]), 0);
    check(rdata[9], "settings held across the stop");
    write_ok(HEADROOM, 3);
    read_expect(HEADROOM, 3);
    check_value("settings landed while idle", settled_at.size(), 0);
    check_value("headroom while idle with settings pending", longint'(headroom), 6);
    apb(1'b1, CONTROL, START, 4'hF, rdata, error, done_cycle);
    check(!error, "start with settings pending");
    first = done_cycle / 2 + 4;
    expect_mark(first, 1, 0, 0, 0, 1, 1024);
    check_headroom("headroom at a start from idle", first, 6, 3);
    check_value("settings landing at a start from idle", settled_at[0], 2 * first - 1);
    settled_at.delete();

    // Applied at once while idle with nothing pending
    apb(1'b1, CONTROL, STOP, 4'hF, rdata, error, done_cycle);
    check(!error, "stop");
    boundary = start_from(first, 1024, done_cycle / 2 + 4);
    void'(expect_boundaries(first, 1024, boundary));
    expect_mark(boundary, 0, 1, 0, 0, 0, 0);
    wait_index(boundary + DELAY_RESET + 4);
    fe_old = fe_cfg;
    fe_new = fe_cfg;
    fe_new.iq_gain = -16'sd5;
    apb(1'b1, IQ_GAIN, 32'h0000_FFFB, 4'hF, rdata, error, done_cycle);
    check(!error, "idle gain write");
    check_front_end("idle gain write", done_cycle / 2 + 1, fe_old, fe_new);
    read(STATUS, rdata);
    check(!rdata[9], "settings pending fe_new an idle write");
    check_value("settings landings while idle", settled_at.size(), 0);
    check_marks("settings while running");
  endtask

  // Sweep registers, rejections and a full sweep with the return action
  task automatic test_sweep();
    logic [31:0] rdata;
    bit error;
    longint done_cycle;
    longint first;
    longint landing;
    longint stage_start;
    longint ready_cycle;
    longint arm_cycle;
    longint boundary;
    longint delta;
    longint windows;
    int steps;
    $display("tb_regs %s: sweep", name);
    reset_plain();
    read_expect(SWEEP_STEP, 0);
    read_expect(SWEEP_K, 1);
    read_expect(SWEEP_COUNT, 1);
    read_expect(SWEEP_END, 0);
    read_expect(SWEEP_CONTROL, 0);
    read_expect(SWEEP_STATUS, 0);
    expect_reject(1'b1, SWEEP_K, 0, 4'hF, E_VALUE);
    expect_reject(1'b1, SWEEP_K, 65536, 4'hF, E_VALUE);
    expect_reject(1'b1, SWEEP_COUNT, 0, 4'hF, E_VALUE);
    expect_reject(1'b1, SWEEP_COUNT, 32'h8000_0001, 4'hF, E_VALUE);
    expect_reject(1'b1, SWEEP_CONTROL, GO | STOP, 4'hF, E_VALUE);
    expect_reject(1'b1, SWEEP_STATUS, 0, 4'hF, E_ADDRESS);
    expect_reject(1'b1, SWEEP_CONTROL, GO, 4'hF, E_SWEEP);
    write_ok(SWEEP_CONTROL, STOP);
    write_ok(SWEEP_CONTROL, 0);
    read_expect(SWEEP_K, 1);
    read_expect(SWEEP_COUNT, 1);

    start_short_windows("sweep setup", first);
    apb(1'b1, COMMIT, NEW_N, 4'hF, rdata, error, done_cycle);
    check(!error, "commit before the sweep");
    expect_reject(1'b1, SWEEP_CONTROL, GO, 4'hF, E_SWEEP);
    check_staging("change before the sweep", done_cycle, 1, 1024);
    boundary = start_from(first, 1024, (done_cycle + 1 + TONES + PIPE_TAIL) / 2 + 4);
    wait_index(boundary + 1);
    void'(expect_boundaries(first, 1024, boundary));
    expect_mark(boundary, 1, 1, 0, 1, 1, 1024);
    check_marks("change before the sweep");
    landed_at.delete();

    // Run K = 3 for three steps and return
    delta = longint'($urandom_range(0, 65535)) - 32768;
    windows = 3;
    steps = 3;
    write_ok(SWEEP_STEP, {16'hA5A5, 16'(delta)});
    read_expect(SWEEP_STEP, {16'h0000, 16'(delta)});
    write_ok(SWEEP_K, 32'(windows));
    write_ok(SWEEP_COUNT, 32'(steps));
    write_ok(SWEEP_END, 32'hFFFF_FFFF);
    read_expect(SWEEP_END, RETURN);
    apb(1'b1, SWEEP_CONTROL, GO, 4'hF, rdata, error, done_cycle);
    check(!error, "GO");
    stage_start = done_cycle + 1;
    ready_cycle = stage_start + TONES + PIPE_TAIL;
    arm_cycle = ready_cycle;
    read_expect(SWEEP_STATUS, SWEEP_RUNNING);
    read(STATUS, rdata);
    check_value("STATUS during the first pass", longint'(rdata & 32'h7F8),
                longint'(STATUS_SWEEP | 32'h58));
    expect_reject(1'b1, COMMIT, SWAP, 4'hF, E_SWEEP);
    expect_reject(1'b1, COMMIT, PLAN, 4'hF, E_SWEEP);
    expect_reject(1'b1, SWEEP_CONTROL, GO, 4'hF, E_SWEEP);
    apb(1'b1, entry_address(0, 3, 0), 32'h0001_0002, 4'hF, rdata, error, done_cycle);
    check(!error, "shadow word 0 during a sweep pass");
    apb(1'b1, entry_address(0, 3, 1), 32'h15, 4'hF, rdata, error, done_cycle);
    check(!error && done_cycle < stage_start + TONES, "shadow write waited for a sweep pass");
    table_model[0][3] = '{w: 2, offset: 1, amp: 5, enable: 1'b1};
    write_ok(N_NEXT, 2048);
    write_ok(SWEEP_K, 7);

    for (int step = 1; step <= steps + 1; step++) begin
      longint offset;
      offset = (step <= steps) ? delta * step : 0;
      check_sweep_pass($sformatf("sweep step %0d", step), ready_cycle, 1, 1024, offset);
      landing = start_from(boundary, 1024, arm_cycle / 2 + 4);
      wait_index(landing + 1);
      check_value($sformatf("sweep step %0d: change_ready rises", step), ready_rise.size(), 1);
      check_value($sformatf("sweep step %0d: change_ready cycle", step), ready_rise[0],
                  arm_cycle);
      ready_rise.delete();
      check_value($sformatf("sweep step %0d: landings", step), landed_at.size(), 1);
      check_value($sformatf("sweep step %0d: landing cycle", step), landed_at[0],
                  2 * landing - 1);
      landed_at.delete();
      if (step > 1) begin
        check_value($sformatf("sweep step %0d: windows per step", step), landing - boundary,
                    windows * 1024);
      end
      void'(expect_boundaries(boundary, 1024, landing));
      sweep_model = (step <= steps) ? step : 0;
      expect_mark(landing, 1, 1, 0, 1, 1, 1024);
      check_marks($sformatf("sweep step %0d", step));
      check_swept_lanes($sformatf("sweep step %0d", step), 1, 1024, offset);
      read_expect(SWEEP_STATUS, ((step <= steps) ? SWEEP_RUNNING : 0) | 32'(sweep_model));
      boundary = landing;
      stage_start = 2 * landing;
      ready_cycle = stage_start + TONES + PIPE_TAIL;
      arm_cycle = 2 * (landing + (windows - 1) * 1024);
      if (arm_cycle < ready_cycle) begin
        arm_cycle = ready_cycle;
      end
    end
    read(STATUS, rdata);
    check_value("STATUS after the sweep", longint'(rdata & 32'h7F8), 32'h40);
    read_expect(N_NEXT, 2048);
    read_expect(SWEEP_K, 7);
    wait_index(boundary + 1024 + 1);
    check_value("landings after the sweep", landed_at.size(), 0);
    check_value("passes after the sweep", writes.size(), 0);
    void'(expect_boundaries(boundary, 1024, boundary + 1025));
    check_marks("after the sweep");
  endtask

  // Stops in the middle of a pass, and a step that lands late
  task automatic test_sweep_stops();
    logic [31:0] rdata;
    bit error;
    longint done_cycle;
    longint first;
    longint landing;
    longint boundary;
    longint ready_cycle;
    longint delta;
    $display("tb_regs %s: sweep stops and a late step", name);
    start_short_windows("sweep stop setup", first);
    wait_index(first + 1);
    check_marks("sweep stop setup");

    // Sweep STOP while the second pass reads the table
    delta = longint'($urandom_range(0, 65535)) - 32768;
    write_ok(SWEEP_STEP, 32'(16'(delta)));
    write_ok(SWEEP_K, 1);
    write_ok(SWEEP_COUNT, 2);
    write_ok(SWEEP_END, 0);
    apb(1'b1, SWEEP_CONTROL, GO, 4'hF, rdata, error, done_cycle);
    check(!error, "GO");
    ready_cycle = done_cycle + 1 + TONES + PIPE_TAIL;
    check_sweep_pass("stopped sweep step 1", ready_cycle, 1, 1024, delta);
    landing = start_from(first, 1024, ready_cycle / 2 + 4);
    void'(expect_boundaries(first, 1024, landing));
    sweep_model = 1;
    expect_mark(landing, 1, 1, 0, 1, 1, 1024);
    write_at(2 * landing + 10, SWEEP_CONTROL, STOP, error);
    check(!error, "sweep STOP during a pass");
    read(STATUS, rdata);
    check_value("STATUS after a sweep STOP", longint'(rdata & 32'h7F8), 32'h40);
    read_expect(SWEEP_STATUS, 1);
    wait_index(landing + 2 * 1024 + 1);
    void'(expect_boundaries(landing, 1024, landing + 2 * 1024 + 1));
    check_value("landings after a sweep STOP", landed_at.size(), 1);
    check_value("staging writes after a sweep STOP", writes.size(), 0);
    landed_at.delete();
    check_marks("sweep STOP during a pass");
    ready_rise.delete();

    // Commit to return the tones to the table words
    apb(1'b1, COMMIT, NEW_N, 4'hF, rdata, error, done_cycle);
    check(!error, "commit after a sweep STOP");
    check_staging("commit after a sweep STOP", done_cycle, 1, 1024);
    boundary = start_from(landing, 1024, (done_cycle + 1 + TONES + PIPE_TAIL) / 2 + 4);
    void'(expect_boundaries(landing + 2 * 1024, 1024, boundary));
    sweep_model = 0;
    expect_mark(boundary, 1, 1, 0, 1, 1, 1024);
    wait_index(boundary + 1);
    check_marks("commit after a sweep STOP");
    check_lanes("commit after a sweep STOP", 1, 1024);
    landed_at.delete();

    // Engine stop while the first pass runs
    apb(1'b1, SWEEP_CONTROL, GO, 4'hF, rdata, error, done_cycle);
    check(!error, "GO");
    ready_cycle = done_cycle + 20;
    write_at(ready_cycle, CONTROL, STOP, error);
    check(!error, "engine stop during a sweep pass");
    read(STATUS, rdata);
    check_value("STATUS after an engine stop", longint'(rdata & 32'h7F8), 32'h40);
    read_expect(SWEEP_STATUS, 0);
    landing = start_from(boundary, 1024, ready_cycle / 2 + 4);
    void'(expect_boundaries(boundary, 1024, landing));
    expect_mark(landing, 0, 1, 0, 0, 0, 0);
    wait_index(landing + DELAY_RESET + 4);
    check_value("landings after an engine stop", landed_at.size(), 0);
    check_value("staging writes after an engine stop", writes.size(), 0);
    check_marks("engine stop during a sweep pass");
    ready_rise.delete();

    // A restart just before the K-th start makes the step late
    apb(1'b1, CONTROL, START, 4'hF, rdata, error, done_cycle);
    check(!error, "start");
    first = done_cycle / 2 + 4;
    expect_mark(first, 1, 0, 0, 0, 1, 1024);
    write_ok(SWEEP_K, 2);
    apb(1'b1, SWEEP_CONTROL, GO, 4'hF, rdata, error, done_cycle);
    check(!error, "GO");
    ready_cycle = done_cycle + 1 + TONES + PIPE_TAIL;
    landing = start_from(first, 1024, ready_cycle / 2 + 4);
    void'(expect_boundaries(first, 1024, landing));
    sweep_model = 1;
    expect_mark(landing, 1, 1, 0, 1, 1, 1024);
    write_at(2 * (landing + 1024 - 2) + 1, CONTROL, START, error);
    check(!error, "restart two samples after the K-1-th start");
    expect_mark(landing + 1024, 1, 1, 0, 0, 0, 1024);
    expect_mark(landing + 1024 + 2, 1, 0, 1, 0, 1, 1024);
    sweep_model = 2;
    expect_mark(landing + 2 * 1024 + 2, 1, 1, 0, 1, 1, 1024);
    wait_index(landing + 2 * 1024 + 3);
    check_marks("late step");
    check_value("landings of the late sweep", landed_at.size(), 2);
    check_value("late landing cycle", landed_at[1], 2 * (landing + 2 * 1024 + 2) - 1);
    read_expect(SWEEP_STATUS, SWEEP_LATE | 2);
    landed_at.delete();
    writes.delete();
    ready_rise.delete();
  endtask

  // Carry into the high half of the sample counter
  // The low half is loaded close to its wrap with the step checks off, because a jump of the
  // counter is what they catch.
  task automatic test_count_high();
    logic [31:0] rdata;
    bit error;
    longint done_cycle;
    longint jump;
    $display("tb_regs %s: sample counter carry", name);
    reset_plain();
    $assertoff(0, u_time);
    @(negedge clk);
    jump = 64'h0000_0000_FFFF_FF00 - ((4 * cyc) & 64'hFFFF_FF00);
    u_time.count_low = u_time.count_low + 32'(jump);
    count_jump = jump;
    step();
    step();
    $asserton(0, u_time);
    while (4 * cyc + count_jump < 64'h1_0000_0010) begin
      apb(1'b0, COUNT_LO, 0, 0, rdata, error, done_cycle);
      check(!error, "COUNT_LO read");
      check_value("COUNT_LO near the carry", longint'(rdata),
                  (4 * done_cycle + count_jump) & 64'hFFFF_FFFF);
      read_expect(COUNT_HI, 32'((4 * done_cycle + count_jump) >> 32));
    end
  endtask

  // PPS page fields and the rules of its control and load writes
  task automatic test_pps_page();
    logic [31:0] rdata;
    bit error;
    longint done_cycle;
    $display("tb_regs %s: PPS page", name);
    reset_plain();
    read_expect(PPS_CONTROL, 0);
    read_expect(PPS_CONFIG, 32'h300);
    read_expect(PPS_WIDTH, 16);
    read_expect(PPS_PERIOD, 1_800_000_000);
    read_expect(PPS_TOLERANCE, 1_800);
    read_expect(PPS_LOAD_LO, 0);
    read_expect(PPS_LOAD_HI, 0);
    read_expect(PPS_STATUS, 0);
    for (int index = 0; index < 7; index++) begin
      read_expect(PPS_CAPTURE_LO + 16'(4 * index), 0);
    end
    expect_reject(1'b0, PPS_COUNTER_BASE + 16'd20, 0, 4'h0, E_ADDRESS);
    expect_reject(1'b1, PPS_STATUS, 0, 4'hF, E_ADDRESS);

    // Accept control writes that arm nothing
    write_ok(PPS_CONTROL, 0);
    write_ok(PPS_CONTROL, DISARM);
    write_ok(PPS_CONTROL, 32'hFFFF_FFFC);
    read_expect(ERROR, 0);
    read_expect(PPS_STATUS, 0);

    // Reject ARM and DISARM together, armed or not
    expect_reject(1'b1, PPS_CONTROL, ARM | DISARM, 4'hF, E_VALUE);
    expect_reject(1'b1, PPS_CONTROL, 32'hFFFF_FFFF, 4'hF, E_VALUE);
    read_expect(PPS_STATUS, 0);

    // Load only a multiple of 16
    write_ok(PPS_LOAD_LO, 32'hFFFF_FFF0);
    read_expect(PPS_LOAD_LO, 32'hFFFF_FFF0);
    write_ok(PPS_LOAD_HI, 32'h8765_4321);
    read_expect(PPS_LOAD_HI, 32'h8765_4321);
    for (int bit_index = 0; bit_index < 4; bit_index++) begin
      expect_reject(1'b1, PPS_LOAD_LO, 32'h0000_1230 | (32'(1) << bit_index), 4'hF, E_VALUE);
    end
    expect_reject(1'b1, PPS_LOAD_LO, 32'hFFFF_FFFF, 4'hF, E_VALUE);
    read_expect(PPS_LOAD_LO, 32'hFFFF_FFF0);
    write_ok(PPS_LOAD_LO, 32'h0000_0010);
    read_expect(PPS_LOAD_LO, 32'h0000_0010);
    write_ok(PPS_LOAD_LO, 0);
    read_expect(PPS_LOAD_LO, 0);
    write_ok(PPS_LOAD_LO, 32'h0001_2340);
    read_expect(PPS_LOAD_LO, 32'h0001_2340);

    // Arm, then meet every rule of an armed start
    write_ok(PPS_CONTROL, ARM);
    read_expect(PPS_STATUS, PPS_ARMED);
    expect_reject(1'b1, PPS_CONTROL, ARM, 4'hF, E_START);
    expect_reject(1'b1, PPS_CONTROL, ARM | DISARM, 4'hF, E_VALUE);
    expect_reject(1'b1, CONTROL, START, 4'hF, E_START);
    expect_reject(1'b1, PPS_LOAD_LO, 32'h0000_0020, 4'hF, E_VALUE);
    expect_reject(1'b1, PPS_LOAD_LO, 32'h0000_0021, 4'hF, E_VALUE);
    expect_reject(1'b1, PPS_LOAD_HI, 32'h0000_0001, 4'hF, E_VALUE);
    read_expect(PPS_LOAD_LO, 32'h0001_2340);
    read_expect(PPS_LOAD_HI, 32'h8765_4321);
    read_expect(PPS_STATUS, PPS_ARMED);
    read(STATUS, rdata);
    check_value("STATUS state and start allowed while armed", longint'(rdata[2:0]), 0);

    // Keep both sticky bits of the page until each is cleared
    apb(1'b1, PPS_CONTROL, ARM, 4'hF, rdata, error, done_cycle);
    check(error, "second ARM accepted");
    apb(1'b1, PPS_LOAD_LO, 32'h0000_0008, 4'hF, rdata, error, done_cycle);
    check(error, "unaligned load time accepted");
    read_expect(ERROR, 32'h24);
    write_ok(ERROR, 32'h04);
    read_expect(ERROR, 32'h20);
    write_ok(ERROR, 32'h20);
    read_expect(ERROR, 32'h00);

    // Disarm, after which arming and loading are accepted again
    write_ok(PPS_CONTROL, DISARM);
    read_expect(PPS_STATUS, 0);
    read(STATUS, rdata);
    check_value("STATUS state and start allowed after DISARM", longint'(rdata[2:0]), 4);
    write_ok(PPS_CONTROL, DISARM);
    write_ok(PPS_LOAD_HI, 32'h0000_0002);
    write_ok(PPS_LOAD_LO, 32'h0000_0100);
    read_expect(PPS_LOAD_HI, 32'h0000_0002);
    read_expect(PPS_LOAD_LO, 32'h0000_0100);
    write_ok(PPS_CONTROL, ARM);
    read_expect(PPS_STATUS, PPS_ARMED);
    write_ok(PPS_CONTROL, DISARM);
    read_expect(PPS_STATUS, 0);
    read_expect(ERROR, 0);

    // Hold the qualifier settings while PPS is enabled
    write_ok(PPS_WIDTH, 32'hFFFF_0020);
    read_expect(PPS_WIDTH, 32'h0000_0020);
    write_ok(PPS_PERIOD, 32'hFFFF_FFFF);
    read_expect(PPS_PERIOD, 32'hFFFF_FFFF);
    write_ok(PPS_TOLERANCE, 32'hABCD_1234);
    read_expect(PPS_TOLERANCE, 32'h0000_1234);
    write_ok(PPS_CONFIG, 32'hFFFF_0501);
    read_expect(PPS_CONFIG, 32'h0000_0501);
    expect_reject(1'b1, PPS_WIDTH, 8, 4'hF, E_VALUE);
    expect_reject(1'b1, PPS_PERIOD, 1_800_000_000, 4'hF, E_VALUE);
    expect_reject(1'b1, PPS_TOLERANCE, 1_800, 4'hF, E_VALUE);
    read_expect(PPS_WIDTH, 32'h0000_0020);
    read_expect(PPS_PERIOD, 32'hFFFF_FFFF);
    read_expect(PPS_TOLERANCE, 32'h0000_1234);
    write_ok(PPS_CONFIG, 32'h0000_0300);
    write_ok(PPS_WIDTH, 0);
    read_expect(PPS_WIDTH, 0);
    read_expect(ERROR, 0);
  endtask

  // Per-tone region address
  function automatic logic [15:0] region_address(input int tone, input int word);
    return REGION_BASE + 16'(16 * tone) + 16'(4 * word);
  endfunction

  // Region access that must complete when the stand-in answers
  task automatic region_access(input bit write, input int tone, input int word,
                               input logic [31:0] data, output logic [31:0] rdata,
                               output longint waits);
    bit error;
    longint done_cycle;
    longint begin_cycle;
    longint accesses;
    accesses = region_accesses;
    begin_cycle = cyc + 1;
    apb(write, region_address(tone, word), data, 4'hF, rdata, error, done_cycle);
    check(!error, $sformatf("region access to tone %0d word %0d rejected", tone, word));
    check_value("region requests of one access", region_accesses - accesses, 1);
    check_value("region access completion", done_cycle, region_done_at);
    waits = done_cycle - begin_cycle;
  endtask

  // Pulse a tracking request in the given cycle
  task automatic track_request_at(input longint cycle);
    goto_cycle(cycle);
    track_status.request = 1'b1;
    step();
    track_status.request = 1'b0;
  endtask

  // Draw the decided offset of every tone, zero for about a quarter of them
  task automatic draw_offsets(input int bound);
    for (int tone = 0; tone < TONES; tone++) begin
      decided[tone] = ($urandom_range(0, 3) == 0) ? 0
          : int'($urandom_range(0, 2 * bound)) - bound;
    end
  endtask

  // Check one tracking pass at the lanes against the table words moved by the decided offsets
  task automatic check_track_pass(input string step, input longint request_cycle, input int bank,
                                  input int n);
    longint stage_start;
    longint ready_cycle;
    entry_t entry;
    int word;
    stage_start = (request_cycle + 1 > TONES) ? request_cycle + 1 : TONES;
    ready_cycle = stage_start + TONES + PIPE_TAIL;
    while (cyc < ready_cycle + 2) begin
      @(negedge clk);
    end
    check_value($sformatf("%s: change_ready rises", step), ready_rise.size(), 1);
    check_value($sformatf("%s: change_ready cycle", step), ready_rise[0], ready_cycle);
    check_value($sformatf("%s: staging writes", step), writes.size(), TONES);
    check_value($sformatf("%s: offsets asked of the loop", step), pass_reads, TONES);
    foreach (writes[index]) begin
      entry = table_model[bank][index];
      word  = swept_word(entry.w, longint'(decided[index]), n);
      check_value($sformatf("%s: tone order", step), writes[index].tone, index);
      check_value($sformatf("%s: wq of tone %0d (w %0d, offset %0d)", step, index, entry.w,
                            decided[index]), writes[index].wq, split_q(word, n));
      check_value($sformatf("%s: wr of tone %0d (w %0d, offset %0d)", step, index, entry.w,
                            decided[index]), writes[index].wr, split_r(word, n));
      check_value($sformatf("%s: offset of tone %0d", step, index), writes[index].offset,
                  planned_offset(entry.offset, index));
      check(writes[index].cycle + LANES_LEAD <= ready_cycle, "staging write too late");
    end
    check_value($sformatf("%s: cycles of the pass marked as tracking", step), track_pass_cycles,
                TONES + PIPE_TAIL);
    check_value($sformatf("%s: cycles of the pass marked as host", step), host_pass_cycles, 0);
    writes.delete();
    ready_rise.delete();
    pass_reads = 0;
    track_pass_cycles = 0;
  endtask

  task automatic check_tracked_lanes(input string step, input int bank, input int n);
    for (int tone = 0; tone < TONES; tone++) begin
      entry_t entry;
      int word;
      entry = table_model[bank][tone];
      word  = swept_word(entry.w, longint'(decided[tone]), n);
      check(active[tone].wq == split_q(word, n) && active[tone].wr == split_r(word, n)
              && active[tone].offset == planned_offset(entry.offset, tone)
              && active[tone].amp == entry.amp && active[tone].enable == entry.enable,
            $sformatf("%s: tracked lane parameters of tone %0d", step, tone));
    end
  endtask

  // Tracking page: reset values, fields, rejections, counters and the per-tone region
  task automatic test_track_page();
    logic [31:0] rdata;
    bit error;
    longint done_cycle;
    longint waits;
    int tone;
    $display("tb_regs %s: tracking page and per-tone region", name);
    reset_plain();
    read_expect(TRACK_MODE, 0);
    read_expect(TRACK_STATUS, 0);
    read_expect(TRACK_SCALE, 0);
    read_expect(TRACK_GAIN, 2);
    read_expect(TRACK_BOUND, 8);
    read_expect(TRACK_OUTLIER, 32'h0008_0400);
    read_expect(TRACK_STEP, 32'h0000_2001);
    for (int index = 0; index < 4; index++) begin
      read_expect(TRACK_COUNTER_BASE + 16'(4 * index), 0);
    end
    check(track_ctl.mode == TRACK_OFF && track_ctl.cfg.scale == 0 && track_ctl.cfg.gain == 2
            && track_ctl.cfg.bound == 8 && track_ctl.cfg.outlier_limit == 16'h0400
            && track_ctl.cfg.outlier_runs == 8 && track_ctl.cfg.step == 1
            && track_ctl.cfg.hysteresis == 8'h20, "loop settings after reset");
    check(!track_ctl.hold && !track_ctl.cancel && !track_ctl.region_access, "loop control after reset");
    check(!time_req.change_track && !time_req.change_off && !time_req.change_cancel
            && !time_req.track_on_next, "sequencer tracking request after reset");

    // Field masks, and the settings reach the loop in the cycle after the write
    apb(1'b1, TRACK_SCALE, 32'hFFFF_FFFF, 4'hF, rdata, error, done_cycle);
    check(!error && track_ctl.cfg.scale == 5'h1F, "scale write");
    read_expect(TRACK_SCALE, 32'h1F);
    write_ok(TRACK_GAIN, 32'hFFFF_FFF5);
    read_expect(TRACK_GAIN, 32'h5);
    write_ok(TRACK_BOUND, 32'hFFFF_FFFF);
    read_expect(TRACK_BOUND, 32'h3FF);
    write_ok(TRACK_OUTLIER, 32'hFFFF_FFFF);
    read_expect(TRACK_OUTLIER, 32'h00FF_FFFF);
    write_ok(TRACK_STEP, 32'hFFFF_FFFF);
    read_expect(TRACK_STEP, 32'h0000_FFFF);
    write_ok(TRACK_SCALE, 32'h0000_0013);
    write_ok(TRACK_GAIN, 32'h0000_0007);
    write_ok(TRACK_BOUND, 32'h0000_0123);
    write_ok(TRACK_OUTLIER, 32'h1234_5678);
    write_ok(TRACK_STEP, 32'h0000_4003);
    check(track_ctl.cfg.scale == 5'h13 && track_ctl.cfg.gain == 4'h7 && track_ctl.cfg.bound == 10'h123
            && track_ctl.cfg.outlier_limit == 16'h5678 && track_ctl.cfg.outlier_runs == 8'h34
            && track_ctl.cfg.step == 8'h03 && track_ctl.cfg.hysteresis == 8'h40,
          "loop settings as written");

    // Rejections of the page, none of which changes a register
    expect_reject(1'b1, TRACK_MODE, 3, 4'hF, E_VALUE);
    expect_reject(1'b1, TRACK_MODE, 32'hFFFF_FFFF, 4'hF, E_VALUE);
    expect_reject(1'b1, TRACK_STEP, 32'h0000_FF00, 4'hF, E_VALUE);
    expect_reject(1'b1, TRACK_STEP, 32'hFFFF_0000, 4'hF, E_VALUE);
    expect_reject(1'b1, TRACK_STATUS, 0, 4'hF, E_ADDRESS);
    expect_reject(1'b1, TRACK_SCALE, 1, 4'h3, E_ADDRESS);
    expect_reject(1'b1, TRACK_MODE, RUN, 4'h1, E_ADDRESS);
    expect_reject(1'b0, 16'h021C, 0, 4'h0, E_ADDRESS);
    expect_reject(1'b1, 16'h021C, 0, 4'hF, E_ADDRESS);
    expect_reject(1'b0, 16'h0230, 0, 4'h0, E_ADDRESS);
    expect_reject(1'b0, 16'h027C, 0, 4'h0, E_ADDRESS);
    expect_reject(1'b0, 16'h0202, 0, 4'h0, E_ADDRESS);
    read_expect(TRACK_MODE, 0);
    read_expect(TRACK_STEP, 32'h0000_4003);
    read_expect(TRACK_SCALE, 32'h13);
    check(track_ctl.mode == TRACK_OFF && time_req.track_on_next == 1'b0, "mode after rejections");

    // Count up to two loop events a cycle, clear with two events in the clearing cycle
    for (int index = 1; index < 4; index++) begin
      track_status.outliers   = (index == 1) ? 2'd2 : 2'd0;
      track_status.reacquires = (index == 2) ? 2'd2 : 2'd0;
      track_status.bound_hits = (index == 3) ? 2'd2 : 2'd0;
      step();
      track_status.outliers   = (index == 1) ? 2'd1 : 2'd0;
      track_status.reacquires = (index == 2) ? 2'd1 : 2'd0;
      track_status.bound_hits = (index == 3) ? 2'd1 : 2'd0;
      step();
      track_status.outliers   = '0;
      track_status.reacquires = '0;
      track_status.bound_hits = '0;
      read_expect(TRACK_COUNTER_BASE + 16'(4 * index), 3);
    end
    read_expect(TRACK_COUNTER_BASE, 0);
    fork
      apb(1'b1, TRACK_COUNTER_BASE + 16'd4, 32'hFFFF_FFFF, 4'hF, rdata, error, done_cycle);
      begin
        step();
        track_status.outliers = 2'd2;
        track_status.bound_hits = 2'd1;
        step();
        track_status.outliers = 2'd0;
        track_status.bound_hits = 2'd0;
      end
    join
    check(!error, "outlier counter clear");
    read_expect(TRACK_COUNTER_BASE + 16'd4, 2);
    read_expect(TRACK_COUNTER_BASE + 16'd12, 4);
    read_expect(TRACK_COUNTER_BASE + 16'd8, 3);
    @(negedge clk);
    u_regs.u_track_regs.u_counters.counter[2] = 32'hFFFF_FFFE;
    step();
    repeat (2) begin
      track_status.reacquires = 2'd2;
      step();
    end
    track_status.reacquires = 2'd0;
    read_expect(TRACK_COUNTER_BASE + 16'd8, 32'hFFFF_FFFF);
    write_ok(TRACK_COUNTER_BASE + 16'd8, 0);
    read_expect(TRACK_COUNTER_BASE + 16'd8, 0);

    // Region words 0 and 1 written and read back through the loop, at every answer latency
    for (int latency = 1; latency <= 4; latency++) begin
      logic [31:0] eta;
      region_latency = latency;
      tone = (latency == 4) ? TONES - 1 : int'($urandom_range(0, TONES - 1));
      eta = $urandom();
      region_access(1'b1, tone, 0, eta, rdata, waits);
      check_value("region write wait", waits, latency);
      check(track_ctl.region_wdata == eta, "region write data");
      region_access(1'b1, tone, 1, 32'hFFFF_FFFF, rdata, waits);
      region_access(1'b0, tone, 0, 0, rdata, waits);
      check_value("region read wait", waits, latency);
      check_value($sformatf("eta of tone %0d", tone), longint'(rdata), longint'(eta));
      region_access(1'b0, tone, 1, 0, rdata, waits);
      check_value($sformatf("enable of tone %0d", tone), longint'(rdata), 1);
      region_word[tone][2] = $urandom();
      region_word[tone][3] = $urandom();
      region_access(1'b0, tone, 2, 0, rdata, waits);
      check_value("offset word", longint'(rdata), longint'(region_word[tone][2]));
      region_access(1'b0, tone, 3, 0, rdata, waits);
      check_value("estimate word", longint'(rdata), longint'(region_word[tone][3]));
    end

    // Region requests that never reach the loop
    waits = region_accesses;
    expect_reject(1'b1, region_address(0, 2), 1, 4'hF, E_ADDRESS);
    expect_reject(1'b1, region_address(TONES - 1, 3), 1, 4'hF, E_ADDRESS);
    expect_reject(1'b1, region_address(1, 0), 1, 4'h7, E_ADDRESS);
    expect_reject(1'b0, region_address(2, 1) + 16'd1, 0, 4'h0, E_ADDRESS);
    expect_reject(1'b1, region_address(3, 0) + 16'd2, 0, 4'hF, E_ADDRESS);
    if (TONES < 1024) begin
      expect_reject(1'b0, region_address(TONES, 0), 0, 4'h0, E_ADDRESS);
      expect_reject(1'b1, region_address(TONES, 1), 0, 4'hF, E_ADDRESS);
      expect_reject(1'b0, 16'hFFFC, 0, 4'h0, E_ADDRESS);
    end
    check_value("region requests of rejected accesses", region_accesses, waits);

    // Wait out the longest busy span of the region
    region_latency = 4;
    region_busy_until = cyc + REGION_WAIT_LIMIT;
    region_access(1'b0, 0, 0, 0, rdata, waits);
    check_value("region wait behind a busy span", waits, REGION_WAIT_LIMIT);
    region_busy_until = -1;
    region_latency = 1;
    read_expect(ERROR, 0);
  endtask

  // Mode changes, tracking passes, commits over them and the return to OFF
  task automatic test_track_loop();
    logic [31:0] rdata;
    bit error;
    longint done_cycle;
    longint first;
    longint landing;
    longint boundary;
    longint request_cycle;
    longint commit_cycle;
    longint ready_cycle;
    $display("tb_regs %s: tracking modes and passes", name);
    start_short_windows("tracking setup", first);
    check_marks("tracking setup");

    // Undo a held RUN with OFF before it lands, since the loop is not yet on
    apb(1'b1, TRACK_MODE, RUN, 4'hF, rdata, error, done_cycle);
    check(!error, "RUN while running, to be undone");
    landing = start_from(first, 1024, done_cycle / 2 + 4);
    apb(1'b1, TRACK_MODE, 0, 4'hF, rdata, error, done_cycle);
    check(!error, "OFF over a held RUN");
    read(STATUS, rdata);
    check(rdata[9] && !rdata[3], "OFF over a held RUN changes the held setting");
    check(!time_req.track_on_next, "loop setting undone while held");
    read_expect(TRACK_STATUS, 0);
    void'(expect_boundaries(first, 1024, landing));
    expect_mark(landing, 1, 1, 0, 0, 1, 1024);
    wait_index(landing + 1);
    check_marks("undone RUN landing");
    check_value("settings landing of the undone RUN", settled_at.size(), 1);
    settled_at.delete();
    check(!tag_seen.track && !tag_seen.land && !tag_seen.clear, "loop off after the undone RUN");
    read_expect(TRACK_STATUS, 0);
    read(STATUS, rdata);
    check(!rdata[9] && !rdata[3], "undone RUN landed");
    first = landing;

    // Turn the loop on while running: a held setting with a new epoch
    apb(1'b1, TRACK_MODE, 32'hFFFF_FFF1, 4'hF, rdata, error, done_cycle);
    check(!error, "RUN while running");
    @(negedge clk);
    #(DRIVE_SKEW);
    check_value("mode reaches the loop", mode_changed_at, done_cycle + 1);
    read_expect(TRACK_MODE, RUN);
    read(STATUS, rdata);
    check(rdata[9] && !rdata[3], "RUN held as a setting");
    check(time_req.track_on_next, "loop setting to the sequencer");
    read_expect(TRACK_STATUS, 0);
    expect_reject(1'b1, SWEEP_CONTROL, GO, 4'hF, E_SWEEP);
    landing = start_from(first, 1024, done_cycle / 2 + 4);
    void'(expect_boundaries(first, 1024, landing));
    expect_mark(landing, 1, 1, 0, 0, 1, 1024);
    wait_index(landing + 1);
    check_marks("loop on at a settings landing");
    check_value("settings landing of the loop", settled_at.size(), 1);
    settled_at.delete();
    check(tag_seen.track && !tag_seen.land && !tag_seen.clear, "tags of the first tracked window");
    read_expect(TRACK_STATUS, LOOP_ON);
    read(STATUS, rdata);
    check(!rdata[9], "setting landed");
    first = landing;

    // RUN and HOLD while the loop is on change the register alone
    apb(1'b1, TRACK_MODE, HOLD, 4'hF, rdata, error, done_cycle);
    check(!error, "HOLD while on");
    @(negedge clk);
    #(DRIVE_SKEW);
    check_value("HOLD reaches the loop", mode_changed_at, done_cycle + 1);
    check(track_ctl.mode == TRACK_HOLD, "HOLD to the loop");
    read(STATUS, rdata);
    check(!rdata[9] && !rdata[3], "HOLD is neither a setting nor a change");
    apb(1'b1, TRACK_MODE, RUN, 4'hF, rdata, error, done_cycle);
    @(negedge clk);
    #(DRIVE_SKEW);
    check_value("RUN reaches the loop", mode_changed_at, done_cycle + 1);
    expect_reject(1'b1, SWEEP_CONTROL, GO, 4'hF, E_SWEEP);

    // A tracking pass, with commits left free and the landing without an epoch
    draw_offsets(8);
    track_pass_cycles = 0;
    host_pass_cycles = 0;
    request_cycle = cyc + 10;
    track_request_at(request_cycle);
    track_status.in_flight = 1'b1;
    read(STATUS, rdata);
    check(!rdata[3] && rdata[4], "STATUS during a tracking pass");
    read_expect(TRACK_STATUS, LOOP_ON | IN_FLIGHT | TRACK_PASS);
    check(time_req.change_track && !time_req.change_off && !track_ctl.hold,
          "tracking change to the sequencer");
    ready_cycle = request_cycle + TONES + TRACK_PIPE_TAIL;
    check_track_pass("tracking pass", request_cycle, 1, 1024);
    read_expect(TRACK_STATUS, LOOP_ON | IN_FLIGHT);
    landing = start_from(first, 1024, ready_cycle / 2 + 4);
    void'(expect_boundaries(first, 1024, landing));
    expect_mark(landing, 1, 1, 0, 1, 0, 1024);
    wait_index(landing + 1);
    check_marks("tracking landing");
    check_value("host landings at a tracking landing", landed_at.size(), 0);
    check_value("tracking landings", track_landed_at.size(), 1);
    check_value("tracking landing cycle", track_landed_at[0], 2 * landing);
    check(tag_seen.land && tag_seen.count == 1 && tag_seen.track, "tags at a tracking landing");
    check(!time_req.change_track && !time_req.change_ready, "tracking change after its landing");
    read_expect(TRACK_COUNTER_BASE, 1);
    read_expect(EPOCH, 32'(epoch_model));
    check_tracked_lanes("tracking landing", 1, 1024);
    track_landed_at.delete();
    track_status.in_flight = 1'b0;
    first = landing;

    // A commit abandons the tracking pass that it meets and starts its own at once
    cancel_at.delete();
    stage_cancel_at.delete();
    draw_offsets(8);
    request_cycle = cyc + 10;
    track_request_at(request_cycle);
    write_at(request_cycle + 10, COMMIT, NEW_N, error);
    commit_cycle = request_cycle + 10;
    check(!error, "commit over a tracking pass");
    check_value("cancel to the loop", cancel_at.size(), 1);
    check_value("cancel cycle", cancel_at[0], commit_cycle);
    check_value("staging cancel", stage_cancel_at.size(), 1);
    check_value("staging cancel cycle", stage_cancel_at[0], commit_cycle);
    @(negedge clk);
    #(DRIVE_SKEW);
    check_value("hold from the cycle after the commit", hold_rose_at, commit_cycle + 1);
    check(!time_req.change_track && track_ctl.hold, "commit ends the tracking change");
    read(STATUS, rdata);
    check(rdata[3] && rdata[4], "commit pending over the abandoned pass");
    track_request_at(cyc + 20);
    track_pass_cycles = 0;
    host_pass_cycles = 0;
    check_staging("commit over a tracking pass", commit_cycle, 1, 1024);
    check_value("offsets asked by the abandoned pass", pass_reads, 10);
    pass_reads = 0;
    landing = start_from(first, 1024, (commit_cycle + 1 + TONES + PIPE_TAIL) / 2 + 4);
    void'(expect_boundaries(first, 1024, landing));
    expect_mark(landing, 1, 1, 0, 1, 1, 1024);
    wait_index(landing + 1);
    check_marks("commit over a tracking pass");
    check(!track_ctl.hold, "hold after the landing");
    check_value("tracking landings after the commit", track_landed_at.size(), 0);
    check(tag_seen.clear && !tag_seen.land, "tags at the commit's landing");
    check_lanes("commit over a tracking pass", 1, 1024);
    landed_at.delete();
    cancel_at.delete();
    stage_cancel_at.delete();
    first = landing;

    // A commit after the tracking pass completed keeps the change from landing
    draw_offsets(8);
    track_pass_cycles = 0;
    host_pass_cycles = 0;
    request_cycle = 2 * first + 6;
    track_request_at(request_cycle);
    ready_cycle = request_cycle + TONES + TRACK_PIPE_TAIL;
    check_track_pass("completed tracking pass", request_cycle, 1, 1024);
    landing = start_from(first, 1024, ready_cycle / 2 + 4);
    check(landing == first + 1024, "tracking landing due at the next boundary");
    write_at(ready_cycle + 6, COMMIT, NEW_N, error);
    commit_cycle = ready_cycle + 6;
    check(!error, "commit over a completed tracking pass");
    check(2 * (landing - 4) > commit_cycle, "commit decides before the landing");
    check_staging("commit over a completed tracking pass", commit_cycle, 1, 1024);
    boundary = start_from(first, 1024, (commit_cycle + 1 + TONES + PIPE_TAIL) / 2 + 4);
    void'(expect_boundaries(first, 1024, boundary));
    expect_mark(boundary, 1, 1, 0, 1, 1, 1024);
    wait_index(boundary + 1);
    check_marks("commit over a completed tracking pass");
    check_value("tracking landings cut by the commit", track_landed_at.size(), 0);
    check_lanes("commit over a completed tracking pass", 1, 1024);
    landed_at.delete();
    cancel_at.delete();
    stage_cancel_at.delete();
    first = boundary;

    // A request in the cycle of a commit starts no pass
    request_cycle = cyc + 10;
    fork
      track_request_at(request_cycle);
      write_at(request_cycle, COMMIT, NEW_N, error);
    join
    check(!error, "commit in the cycle of a request");
    check_value("cancel with the request", cancel_at[0], request_cycle);
    check_value("staging cancel with no tracking pass", stage_cancel_at.size(), 0);
    check_staging("commit in the cycle of a request", request_cycle, 1, 1024);
    check_value("offsets asked with no tracking pass", pass_reads, 0);
    landing = start_from(first, 1024, (request_cycle + 1 + TONES + PIPE_TAIL) / 2 + 4);
    void'(expect_boundaries(first, 1024, landing));
    expect_mark(landing, 1, 1, 0, 1, 1, 1024);
    wait_index(landing + 1);
    check_marks("commit in the cycle of a request");
    landed_at.delete();
    cancel_at.delete();
    first = landing;

    // The return to OFF cancels a tracking pass and is a change with its own pass
    draw_offsets(8);
    request_cycle = cyc + 10;
    track_request_at(request_cycle);
    write_at(request_cycle + 12, TRACK_MODE, 0, error);
    commit_cycle = request_cycle + 12;
    check(!error, "return to OFF");
    check_value("cancel of the return", cancel_at[0], commit_cycle);
    check_value("staging cancel of the return", stage_cancel_at[0], commit_cycle);
    check(time_req.change_off && !time_req.change_track && track_ctl.hold, "return to the sequencer");
    check(track_ctl.mode == TRACK_OFF, "mode OFF to the loop");
    read_expect(TRACK_MODE, 0);
    read(STATUS, rdata);
    check_value("STATUS of the return", longint'(rdata & 32'h398), longint'(STATUS_PENDING | STATUS_STAGING));
    read_expect(TRACK_STATUS, LOOP_ON | RETURN_PENDING);
    expect_reject(1'b1, COMMIT, SWAP, 4'hF, E_COMMIT);
    expect_reject(1'b1, COMMIT, PLAN, 4'hF, E_COMMIT);
    expect_reject(1'b1, TRACK_MODE, RUN, 4'hF, E_COMMIT);
    expect_reject(1'b1, TRACK_MODE, HOLD, 4'hF, E_COMMIT);
    expect_reject(1'b1, TRACK_MODE, 0, 4'hF, E_COMMIT);
    expect_reject(1'b1, TRACK_MODE, 3, 4'hF, E_VALUE);
    expect_reject(1'b1, SWEEP_CONTROL, GO, 4'hF, E_SWEEP);
    check_staging("return to OFF", commit_cycle, 1, 1024);
    landing = start_from(first, 1024, (commit_cycle + 1 + TONES + PIPE_TAIL) / 2 + 4);
    void'(expect_boundaries(first, 1024, landing));
    expect_mark(landing, 1, 1, 0, 1, 1, 1024);
    wait_index(landing + 1);
    check_marks("return to OFF");
    check(!tag_seen.track && tag_seen.clear, "tags at the return to OFF");
    read_expect(TRACK_STATUS, 0);
    read(STATUS, rdata);
    check(!rdata[3] && !rdata[9], "STATUS after the return");
    check(!time_req.change_off && !time_req.track_on_next && !track_ctl.hold, "loop off");
    check_lanes("return to OFF", 1, 1024);
    write_ok(TRACK_MODE, 0);
    read(STATUS, rdata);
    check(!rdata[9], "OFF with the loop off holds nothing");
    landed_at.delete();
    cancel_at.delete();
    stage_cancel_at.delete();
    first = landing;

    // A sweep and the mode keep each other out
    write_ok(SWEEP_K, 1);
    write_ok(SWEEP_COUNT, 2);
    write_ok(SWEEP_STEP, 5);
    write_ok(SWEEP_CONTROL, GO);
    expect_reject(1'b1, TRACK_MODE, RUN, 4'hF, E_SWEEP);
    expect_reject(1'b1, TRACK_MODE, HOLD, 4'hF, E_SWEEP);
    expect_reject(1'b1, TRACK_MODE, 3, 4'hF, E_VALUE);
    write_ok(TRACK_MODE, 0);
    read(STATUS, rdata);
    check(!rdata[9], "OFF during a sweep holds nothing");
    write_ok(SWEEP_CONTROL, STOP);

    // Idle: the setting applies at once, and OFF before the first window undoes it
    apb(1'b1, CONTROL, STOP, 4'hF, rdata, error, done_cycle);
    boundary = start_from(first, 1024, done_cycle / 2 + 4);
    wait_index(boundary + DELAY_RESET + 4);
    write_ok(TRACK_MODE, RUN);
    read(STATUS, rdata);
    check(!rdata[9] && !rdata[3], "RUN while idle applies at once");
    check(time_req.track_on_next, "loop setting while idle");
    write_ok(TRACK_MODE, 0);
    read(STATUS, rdata);
    check(!rdata[9] && !rdata[3], "OFF before the loop ran applies at once");
    check(!time_req.track_on_next, "loop setting undone while idle");
    apb(1'b1, CONTROL, START, 4'hF, rdata, error, done_cycle);
    first = done_cycle / 2 + 4;
    wait_index(first + 1);
    check(!tag_seen.track, "loop off at the start");
    read_expect(TRACK_STATUS, 0);

    // Idle with the loop on: OFF is the return, landing at the next start from idle
    apb(1'b1, CONTROL, STOP, 4'hF, rdata, error, done_cycle);
    boundary = start_from(first, 1024, done_cycle / 2 + 4);
    wait_index(boundary + DELAY_RESET + 4);
    write_ok(TRACK_MODE, HOLD);
    apb(1'b1, CONTROL, START, 4'hF, rdata, error, done_cycle);
    first = done_cycle / 2 + 4;
    wait_index(first + 1);
    check(tag_seen.track, "loop on at a start from idle");
    read_expect(TRACK_STATUS, LOOP_ON);
    apb(1'b1, CONTROL, STOP, 4'hF, rdata, error, done_cycle);
    boundary = start_from(first, 1024, done_cycle / 2 + 4);
    wait_index(boundary + DELAY_RESET + 4);
    writes.delete();
    ready_rise.delete();
    apb(1'b1, TRACK_MODE, 0, 4'hF, rdata, error, done_cycle);
    check(!error, "return to OFF while idle");
    read(STATUS, rdata);
    check(rdata[3] && !rdata[9], "return pending while idle");
    check_staging("return to OFF while idle", done_cycle, 1, 1024);
    apb(1'b1, CONTROL, START, 4'hF, rdata, error, done_cycle);
    first = done_cycle / 2 + 4;
    wait_index(first + 1);
    check(!tag_seen.track && tag_seen.clear, "return lands at the start from idle");
    read_expect(TRACK_STATUS, 0);
    read(STATUS, rdata);
    check(!rdata[3], "return landed");
    seen.delete();
    want.delete();
    landed_at.delete();
    read_expect(ERROR, 0);
  endtask


  // Capture page
  function automatic logic [15:0] capture_address(input int tone, input int word);
    return CAPTURE_REGION_BASE + 16'(16 * tone) + 16'(4 * word);
  endfunction

  function automatic capture_tag_t capture_tag(input logic [31:0] mode);
    capture_tag_t tag;
    tag.on = mode[0];
    tag.output_sel = output_sel_e'(mode[5:4]);
    return tag;
  endfunction

  // Capture region access that must complete when the stand-in answers
  task automatic capture_region_access(input bit write, input int tone, input int word,
                                       input logic [31:0] data, output logic [31:0] rdata,
                                       output longint waits);
    bit error;
    longint done_cycle;
    longint begin_cycle;
    longint accesses;
    longint track_accesses;
    accesses = capture_accesses;
    track_accesses = region_accesses;
    begin_cycle = cyc + 1;
    apb(write, capture_address(tone, word), data, 4'hF, rdata, error, done_cycle);
    check(!error, $sformatf("capture region access to tone %0d word %0d rejected", tone, word));
    check_value("capture region requests of one access", capture_accesses - accesses, 1);
    check_value("tracking region requests of a capture access", region_accesses, track_accesses);
    check_value("capture region access completion", done_cycle, capture_done_at);
    waits = done_cycle - begin_cycle;
  endtask

  // Drive one cycle of capture events and add them to the expected counts
  task automatic capture_events(inout longint expected[CAPTURE_COUNTERS], input bit clear_cycle,
                                input int cleared);
    longint counts[CAPTURE_COUNTERS];
    counts[0] = $urandom_range(0, 2);
    counts[1] = $urandom_range(0, 1);
    counts[2] = $urandom_range(0, 2);
    counts[3] = $urandom_range(0, 1);
    counts[4] = ($urandom_range(0, 3) == 0) ? $urandom_range(0, TONES) : 0;
    counts[5] = $urandom_range(0, 2);
    counts[6] = $urandom_range(0, 1);
    counts[7] = $urandom_range(0, 1);
    if (clear_cycle && counts[cleared] == 0) begin
      counts[cleared] = (cleared == 4) ? $urandom_range(1, TONES) : 1;
    end
    capture_status.triggers  = 2'(counts[0]);
    event_status.sent        = 1'(counts[1]);
    event_status.lost        = 2'(counts[2]);
    event_status.vetoed      = 1'(counts[3]);
    capture_status.aborted   = (TONE_INDEX_BITS + 1)'(counts[4]);
    capture_status.truncated = 2'(counts[5]);
    event_status.coincident  = 1'(counts[6]);
    event_status.drop        = 1'(counts[7]);
    for (int index = 0; index < CAPTURE_COUNTERS; index++) begin
      if (clear_cycle && index == cleared) begin
        expected[index] = counts[index];
      end else begin
        expected[index] += counts[index];
        if (expected[index] > 64'hFFFF_FFFF) begin
          expected[index] = 64'hFFFF_FFFF;
        end
      end
    end
    step();
    capture_status.triggers  = '0;
    capture_status.aborted   = '0;
    capture_status.truncated = '0;
    event_status             = '0;
  endtask

  task automatic check_capture_counters(input string step, input longint expected[CAPTURE_COUNTERS]);
    for (int index = 0; index < CAPTURE_COUNTERS; index++) begin
      logic [31:0] data;
      read(CAPTURE_COUNTER_BASE + 16'(4 * index), data);
      check_value($sformatf("%s: capture counter %0d", step, index), longint'(data),
                  expected[index]);
    end
  endtask

  // Capture page: reset values, fields, rejections, counters and the per-tone capture region
  task automatic test_capture_page();
    logic [31:0] rdata;
    bit error;
    longint done_cycle;
    longint waits;
    longint expected[CAPTURE_COUNTERS];
    int tone;
    $display("tb_regs %s: capture page and per-tone capture region", name);

    // Reset values, read in the first cycle after reset and after it
    reset_with_access(1'b0, CAPTURE_CONTROL, 32'h0, rdata, error);
    check(!error, "CAPTURE_CONTROL read in cycle 0");
    check_value("CAPTURE_CONTROL in cycle 0", longint'(rdata), 32'h0000_1401);
    read_expect(CAPTURE_MODE, 0);
    read_expect(CAPTURE_STATUS, 0);
    read_expect(CAPTURE_CONTROL, 32'h0000_1401);
    read_expect(CAPTURE_TIMING, 32'h0010_4004);
    read_expect(CAPTURE_COINCIDENCE, 32'h0000_0010);
    for (int index = 0; index < CAPTURE_COUNTERS; index++) begin
      read_expect(CAPTURE_COUNTER_BASE + 16'(4 * index), 0);
    end
    check(capture_ctl.cfg.negative && !capture_ctl.cfg.veto && capture_ctl.cfg.gain == 4
            && capture_ctl.cfg.end_shift == 1 && capture_ctl.cfg.holdoff == 4
            && capture_ctl.cfg.max_length == 64 && capture_ctl.cfg.warmup == 16
            && capture_ctl.cfg.coincidence == 16, "capture settings after reset");
    check(!capture_ctl.region_access && time_req.capture_next == '0,
          "capture control after reset");

    // Writes in the first cycle after reset
    reset_with_access(1'b1, CAPTURE_TIMING, 32'h00FF_0203, rdata, error);
    check(!error, "CAPTURE_TIMING write in cycle 0");
    check(capture_ctl.cfg.holdoff == 3 && capture_ctl.cfg.max_length == 2
            && capture_ctl.cfg.warmup == 255, "timing written in cycle 0");
    read_expect(CAPTURE_TIMING, 32'h00FF_0203);
    reset_with_access(1'b1, CAPTURE_MODE, CAPTURE_ON | CAPTURE_BOTH, rdata, error);
    check(!error, "CAPTURE_MODE write in cycle 0");
    check(time_req.capture_next == capture_tag(CAPTURE_ON | CAPTURE_BOTH),
          "capture setting written in cycle 0");
    read_expect(CAPTURE_MODE, CAPTURE_ON | CAPTURE_BOTH);
    read(STATUS, rdata);
    check(!rdata[9], "no settings pending after a capture write while idle");
    reset_plain();

    // Field masks, and the settings reach the capture unit in the cycle after the write
    apb(1'b1, CAPTURE_CONTROL, 32'hFFFF_FCFF, 4'hF, rdata, error, done_cycle);
    check(!error, "control write with G_b = 12");
    check(capture_ctl.cfg.negative && capture_ctl.cfg.veto && capture_ctl.cfg.gain == 12
            && capture_ctl.cfg.end_shift == 15, "control fields");
    read_expect(CAPTURE_CONTROL, 32'h0000_FC03);
    write_ok(CAPTURE_CONTROL, 32'h0000_0000);
    check(!capture_ctl.cfg.negative && !capture_ctl.cfg.veto && capture_ctl.cfg.gain == 0
            && capture_ctl.cfg.end_shift == 0, "control cleared");
    read_expect(CAPTURE_CONTROL, 0);
    write_ok(CAPTURE_TIMING, 32'hFFFF_FFFF);
    read_expect(CAPTURE_TIMING, 32'h00FF_FFFF);
    write_ok(CAPTURE_TIMING, 32'h0000_0200);
    check(capture_ctl.cfg.holdoff == 0 && capture_ctl.cfg.max_length == 2
            && capture_ctl.cfg.warmup == 0, "warm-up 0 passed on as written");
    read_expect(CAPTURE_TIMING, 32'h0000_0200);
    write_ok(CAPTURE_COINCIDENCE, 32'hFFFF_FFFF);
    read_expect(CAPTURE_COINCIDENCE, 32'h0000_0FFF);
    check(capture_ctl.cfg.coincidence == 12'hFFF, "coincidence limit");
    write_ok(CAPTURE_CONTROL, 32'h0000_2C01);
    write_ok(CAPTURE_TIMING, 32'h0008_3005);
    write_ok(CAPTURE_COINCIDENCE, 32'h0000_0123);
    write_ok(CAPTURE_MODE, 32'hFFFF_FFC1);
    read_expect(CAPTURE_MODE, CAPTURE_ON);
    write_ok(CAPTURE_MODE, 0);
    read_expect(CAPTURE_MODE, 0);

    // Rejections, the address rule first, none of which changes a register
    expect_reject(1'b1, CAPTURE_MODE, 32'h0000_0030, 4'hF, E_VALUE);
    expect_reject(1'b1, CAPTURE_MODE, 32'h0000_0031, 4'hF, E_VALUE);
    expect_reject(1'b1, CAPTURE_MODE, CAPTURE_BOTH, 4'hF, E_VALUE);
    expect_reject(1'b1, CAPTURE_MODE, CAPTURE_EVENTS, 4'hF, E_VALUE);
    expect_reject(1'b1, CAPTURE_MODE, 32'hFFFF_FFFF, 4'hF, E_VALUE);
    expect_reject(1'b1, CAPTURE_MODE, 32'hFFFF_FFEE, 4'hF, E_VALUE);
    expect_reject(1'b1, CAPTURE_CONTROL, 32'h0000_0D00, 4'hF, E_VALUE);
    expect_reject(1'b1, CAPTURE_CONTROL, 32'hFFFF_FFFF, 4'hF, E_VALUE);
    expect_reject(1'b1, CAPTURE_TIMING, 32'h0000_0100, 4'hF, E_VALUE);
    expect_reject(1'b1, CAPTURE_TIMING, 32'hFFFF_00FF, 4'hF, E_VALUE);
    expect_reject(1'b1, CAPTURE_MODE, 32'h0000_0030, 4'h7, E_ADDRESS);
    expect_reject(1'b1, CAPTURE_CONTROL, 32'h0000_0D00, 4'hE, E_ADDRESS);
    expect_reject(1'b1, CAPTURE_TIMING, 32'h0000_0000, 4'h0, E_ADDRESS);
    expect_reject(1'b1, CAPTURE_MODE + 16'd2, 32'h0000_0030, 4'hF, E_ADDRESS);
    expect_reject(1'b1, CAPTURE_STATUS, CAPTURE_ON, 4'hF, E_ADDRESS);
    expect_reject(1'b0, CAPTURE_MODE + 16'd1, 0, 4'h0, E_ADDRESS);
    expect_reject(1'b0, 16'h0294, 0, 4'h0, E_ADDRESS);
    expect_reject(1'b1, 16'h0298, 1, 4'hF, E_ADDRESS);
    expect_reject(1'b0, 16'h029C, 0, 4'h0, E_ADDRESS);
    expect_reject(1'b0, 16'h02C0, 0, 4'h0, E_ADDRESS);
    expect_reject(1'b1, 16'h02FC, 1, 4'hF, E_ADDRESS);
    read_expect(CAPTURE_MODE, 0);
    read_expect(CAPTURE_CONTROL, 32'h0000_2C01);
    read_expect(CAPTURE_TIMING, 32'h0008_3005);
    read_expect(CAPTURE_COINCIDENCE, 32'h0000_0123);
    read(STATUS, rdata);
    check(!rdata[9], "no settings pending after rejected capture writes");
    check(time_req.capture_next == '0, "capture setting after rejections");
    check(capture_ctl.cfg.negative && !capture_ctl.cfg.veto && capture_ctl.cfg.gain == 12
            && capture_ctl.cfg.end_shift == 2 && capture_ctl.cfg.holdoff == 5
            && capture_ctl.cfg.max_length == 8'h30 && capture_ctl.cfg.warmup == 8
            && capture_ctl.cfg.coincidence == 12'h123, "capture settings after rejections");

    // Count up to two events a cycle, many aborted pulses at once, and clear in a cycle with events
    for (int index = 0; index < CAPTURE_COUNTERS; index++) begin
      expected[index] = 0;
    end
    repeat (40) begin
      capture_events(expected, 1'b0, 0);
    end
    capture_status.aborted = (TONE_INDEX_BITS + 1)'(TONES);
    expected[4] += TONES;
    step();
    capture_status.aborted = '0;
    check_capture_counters("events", expected);
    for (int index = 0; index < CAPTURE_COUNTERS; index++) begin
      fork
        apb(1'b1, CAPTURE_COUNTER_BASE + 16'(4 * index), 32'hFFFF_FFFF, 4'hF, rdata, error,
            done_cycle);
        begin
          step();
          capture_events(expected, 1'b1, index);
        end
      join
      check(!error, "capture counter clear");
      check_capture_counters($sformatf("clear of counter %0d with events", index), expected);
    end

    // Saturate a stepped counter and the summed one
    @(negedge clk);
    u_regs.u_capture_regs.u_counters.counter[0] = 32'hFFFF_FFFE;
    u_regs.u_capture_regs.u_counters.counter[4] = 32'hFFFF_FFFF - 32'(TONES) + 32'd2;
    expected[0] = 64'hFFFF_FFFE;
    expected[4] = 64'hFFFF_FFFF - TONES + 2;
    step();
    capture_status.triggers = 2'd2;
    capture_status.aborted = (TONE_INDEX_BITS + 1)'(TONES - 2);
    step();
    capture_status.aborted = (TONE_INDEX_BITS + 1)'(1);
    step();
    capture_status.triggers = '0;
    capture_status.aborted = '0;
    expected[0] = 64'hFFFF_FFFF;
    expected[4] = 64'hFFFF_FFFF;
    check_capture_counters("saturation", expected);
    write_ok(CAPTURE_COUNTER_BASE + 16'd16, 0);
    read_expect(CAPTURE_COUNTER_BASE + 16'd16, 0);

    // Region words through the capture unit's port, at every answer latency, first and last tone
    for (int latency = 1; latency <= 4; latency++) begin
      logic [31:0] threshold;
      logic [31:0] baseline;
      logic [31:0] state;
      capture_latency = latency;
      tone = (latency == 1) ? 0 : (latency == 4) ? TONES - 1 : int'($urandom_range(1, TONES - 2));
      threshold = $urandom();
      capture_region_access(1'b1, tone, 0, threshold, rdata, waits);
      check_value("capture region write wait", waits, latency);
      check_value($sformatf("threshold of tone %0d at the capture unit", tone),
                  longint'(capture_word[tone][0]), longint'(threshold));
      capture_region_access(1'b1, tone, 1, 32'hFFFF_FFFF, rdata, waits);
      check_value($sformatf("enable word of tone %0d at the capture unit", tone),
                  longint'(capture_word[tone][1]), 32'hFFFF_FFFF);
      capture_region_access(1'b0, tone, 0, 0, rdata, waits);
      check_value("capture region read wait", waits, latency);
      check_value($sformatf("threshold of tone %0d", tone), longint'(rdata), longint'(threshold));
      baseline = $urandom();
      state = $urandom();
      capture_word[tone][2] = baseline;
      capture_word[tone][3] = state;
      capture_region_access(1'b0, tone, 2, 0, rdata, waits);
      check_value("baseline word", longint'(rdata), longint'(baseline));
      capture_region_access(1'b0, tone, 3, 0, rdata, waits);
      check_value("state word", longint'(rdata), longint'(state));
    end

    // Region requests that never reach the capture unit
    waits = capture_accesses;
    expect_reject(1'b1, capture_address(0, 2), 1, 4'hF, E_ADDRESS);
    expect_reject(1'b1, capture_address(TONES - 1, 3), 1, 4'hF, E_ADDRESS);
    expect_reject(1'b1, capture_address(1, 0), 1, 4'h7, E_ADDRESS);
    expect_reject(1'b0, capture_address(2, 1) + 16'd1, 0, 4'h0, E_ADDRESS);
    expect_reject(1'b1, capture_address(3, 0) + 16'd2, 0, 4'hF, E_ADDRESS);
    if (TONES < 1024) begin
      expect_reject(1'b0, capture_address(TONES, 0), 0, 4'h0, E_ADDRESS);
      expect_reject(1'b1, capture_address(TONES, 1), 0, 4'hF, E_ADDRESS);
      expect_reject(1'b0, 16'h7FFC, 0, 4'h0, E_ADDRESS);
    end
    check_value("capture region requests of rejected accesses", capture_accesses, waits);

    // Wait out the longest busy span of the capture region
    capture_latency = 4;
    capture_busy_until = cyc + CAPTURE_WAIT_LIMIT;
    capture_region_access(1'b0, TONES - 1, 1, 0, rdata, waits);
    check_value("capture region wait behind a busy span", waits, CAPTURE_WAIT_LIMIT);
    capture_busy_until = -1;
    capture_latency = 1;
    read_expect(ERROR, 0);
  endtask

  // Capture setting applied at once while idle and held while windows run
  task automatic test_capture_setting();
    logic [31:0] rdata;
    bit error;
    longint done_cycle;
    longint first;
    longint landing;
    longint boundary;
    capture_tag_t both;
    capture_tag_t events_only;
    capture_tag_t windows_only;
    $display("tb_regs %s: capture setting while idle and while running", name);
    both = capture_tag(CAPTURE_ON | CAPTURE_BOTH);
    events_only = capture_tag(CAPTURE_ON | CAPTURE_EVENTS);
    windows_only = capture_tag(CAPTURE_ON);
    reset_plain();

    // Applied at once while idle, and shown at the next start
    apb(1'b1, CAPTURE_MODE, CAPTURE_ON | CAPTURE_BOTH, 4'hF, rdata, error, done_cycle);
    check(!error, "capture write while idle");
    check(time_req.capture_next == both, "idle capture write in force at once");
    read(STATUS, rdata);
    check(!rdata[9], "settings pending after an idle capture write");
    read_expect(CAPTURE_MODE, CAPTURE_ON | CAPTURE_BOTH);
    read_expect(CAPTURE_STATUS, 0);
    start_windows("capture setup", first);
    check(capture_at_start.exists(first) && capture_at_start[first] == both,
          "capture tag of the first start after an idle write");
    check_value("capture status changes", capture_changed_at.size(), 1);
    check_value("capture status change at the first start", capture_changed_at[0], 2 * first);
    capture_changed_at.delete();
    read_expect(CAPTURE_STATUS, CAPTURE_ON | CAPTURE_BOTH);

    // Held while running, joined by a write in the last cycle before the landing start
    apb(1'b1, CAPTURE_MODE, CAPTURE_ON | CAPTURE_EVENTS, 4'hF, rdata, error, done_cycle);
    check(!error, "capture write while running");
    landing = start_from(first, 1024, done_cycle / 2 + 4);
    read(STATUS, rdata);
    check(rdata[9], "settings pending after a capture write while running");
    read_expect(CAPTURE_MODE, CAPTURE_ON | CAPTURE_EVENTS);
    read_expect(CAPTURE_STATUS, CAPTURE_ON | CAPTURE_BOTH);
    check(time_req.capture_next == both, "held capture setting kept from the sequencer");
    write_at(2 * landing - 1, CAPTURE_MODE, CAPTURE_ON, error);
    check(!error, "capture write in the last cycle before the start");
    read(STATUS, rdata);
    check(!rdata[9], "settings pending after the landing");
    check_value("settings landed", settled_at.size(), 1);
    check_value("settings landing cycle", settled_at[0], 2 * landing - 1);
    settled_at.delete();
    check_value("capture status changes at the landing", capture_changed_at.size(), 1);
    check_value("capture status change at the landing start", capture_changed_at[0], 2 * landing);
    capture_changed_at.delete();
    check(capture_at_start[landing] == windows_only, "capture tag at the landing start");
    for (longint start = first + 1024; start < landing; start += 1024) begin
      check(capture_at_start[start] == both, $sformatf("capture tag at start %0d", start));
    end
    read_expect(CAPTURE_STATUS, CAPTURE_ON);
    void'(expect_boundaries(first, 1024, landing));
    expect_mark(landing, 1, 1, 0, 0, 1, 1024);

    // A write in the first cycle of a start waits for the next start
    boundary = landing + 1024;
    write_at(2 * boundary, CAPTURE_MODE, 0, error);
    check(!error, "capture write in the first cycle of a start");
    read(STATUS, rdata);
    check(rdata[9], "settings pending after a write at a start");
    wait_index(boundary + 1024 + 1);
    check(capture_at_start[boundary] == windows_only, "capture tag at the start of the write");
    check(capture_at_start[boundary + 1024] == '0, "capture tag at the next start");
    check_value("capture status changes", capture_changed_at.size(), 1);
    check_value("capture status change at the next start", capture_changed_at[0],
                2 * (boundary + 1024));
    capture_changed_at.delete();
    check_value("settings landing at the next start", settled_at[0], 2 * (boundary + 1024) - 1);
    settled_at.delete();
    expect_mark(boundary, 1, 1, 0, 0, 0, 1024);
    expect_mark(boundary + 1024, 1, 1, 0, 0, 1, 1024);
    boundary += 1024;

    // Held across a stop, joined by a headroom write while idle, landed at the next start
    write_ok(CAPTURE_MODE, CAPTURE_ON | CAPTURE_BOTH);
    apb(1'b1, CONTROL, STOP, 4'hF, rdata, error, done_cycle);
    check(!error, "stop with a capture setting pending");
    landing = start_from(boundary, 1024, done_cycle / 2 + 4);
    void'(expect_boundaries(boundary, 1024, landing));
    boundary = landing;
    expect_mark(boundary, 0, 1, 0, 0, 0, 0);
    wait_index(boundary + DELAY_RESET + 4);
    read(STATUS, rdata);
    check_value("state after the stop", longint'(rdata[1:0]), 0);
    check(rdata[9], "capture setting held across the stop");
    read_expect(CAPTURE_STATUS, 0);
    check(time_req.capture_next == '0, "capture setting held while idle");
    write_ok(HEADROOM, 5);
    apb(1'b1, CONTROL, START, 4'hF, rdata, error, done_cycle);
    check(!error, "start with a capture setting pending");
    first = done_cycle / 2 + 4;
    expect_mark(first, 1, 0, 0, 0, 1, 1024);
    check_headroom("headroom landing with the capture setting", first, 4, 5);
    check(capture_at_start[first] == both, "capture tag at a start from idle");
    check_value("capture status change at a start from idle", capture_changed_at[0], 2 * first);
    check_value("settings landing at a start from idle", settled_at[0], 2 * first - 1);
    capture_changed_at.delete();
    settled_at.delete();

    // Applied at once after the stop with nothing pending, leaving the status of the last start
    apb(1'b1, CONTROL, STOP, 4'hF, rdata, error, done_cycle);
    check(!error, "stop");
    boundary = start_from(first, 1024, done_cycle / 2 + 4);
    void'(expect_boundaries(first, 1024, boundary));
    expect_mark(boundary, 0, 1, 0, 0, 0, 0);
    wait_index(boundary + DELAY_RESET + 4);
    write_ok(CAPTURE_MODE, 0);
    check(time_req.capture_next == '0, "idle capture write after a stop in force at once");
    read(STATUS, rdata);
    check(!rdata[9], "settings pending after an idle capture write");
    read_expect(CAPTURE_STATUS, CAPTURE_ON | CAPTURE_BOTH);
    check_value("settings landings while idle", settled_at.size(), 0);
    check_value("capture status changes while idle", capture_changed_at.size(), 0);
    check_marks("capture setting");
  endtask

  // Excitation mode as a held setting, and the phase plan through commits
  task automatic test_excitation_plan();
    logic [31:0] rdata;
    bit error;
    longint done_cycle;
    longint commit_cycle;
    longint first;
    longint landing;
    longint boundary;
    longint index;
    logic [31:0] seed;
    $display("tb_regs %s: excitation mode and phase plan", name);
    reset_plain();
    read_expect(EXCITATION, 0);
    read_expect(EXCITATION_STATUS, 0);
    read_expect(PLAN_NEXT, 0);
    read_expect(PLAN_NEXT_SEED, 1);
    read_expect(PLAN_ACTIVE, 0);
    read_expect(PLAN_ACTIVE_SEED, 1);
    check(tone_cfg.excite == EXCITE_SINE, "excitation mode after reset");

    // Apply a write at once while idle, from the next index in either cycle
    index = cyc / 2 + 8;
    write_at(2 * index, EXCITATION, SQUARE, error);
    check(!error, "excitation write in the first cycle while idle");
    read_expect(EXCITATION, SQUARE);
    read_expect(EXCITATION_STATUS, SQUARE);
    read(STATUS, rdata);
    check(!rdata[9], "settings pending after an idle excitation write");
    check_value("excitation changes after a write in the first cycle", excite_changed_at.size(), 1);
    check_value("excitation change after a write in the first cycle", excite_changed_at[0],
                2 * (index + 1));
    excite_changed_at.delete();
    index = cyc / 2 + 8;
    write_at(2 * index + 1, EXCITATION, 0, error);
    check(!error, "excitation write in the second cycle while idle");
    read_expect(EXCITATION_STATUS, 0);
    check_value("excitation changes after a write in the second cycle", excite_changed_at.size(),
                1);
    check_value("excitation change after a write in the second cycle", excite_changed_at[0],
                2 * (index + 1));
    excite_changed_at.delete();
    write_ok(EXCITATION, SQUARE);
    start_windows("excitation setup", first);
    check(tone_cfg.excite == EXCITE_SQUARE, "excitation mode at the first start");
    excite_changed_at.delete();

    // Hold a write while running, refuse the loop meanwhile, and land it at a start
    apb(1'b1, EXCITATION, 0, 4'hF, rdata, error, done_cycle);
    check(!error, "excitation write while running");
    landing = start_from(first, 1024, done_cycle / 2 + 4);
    read(STATUS, rdata);
    check(rdata[9], "settings pending after an excitation write while running");
    read_expect(EXCITATION, 0);
    read_expect(EXCITATION_STATUS, SQUARE | EXCITE_HELD);
    expect_reject(1'b1, TRACK_MODE, RUN, 4'hF, E_SWEEP);
    expect_reject(1'b1, TRACK_MODE, HOLD, 4'hF, E_SWEEP);
    write_ok(TRACK_MODE, 0);
    check(tone_cfg.excite == EXCITE_SQUARE, "held excitation mode kept from the lanes");
    wait_index(landing + 1);
    check_value("excitation changes at the landing", excite_changed_at.size(), 1);
    check_value("excitation change at the landing start", excite_changed_at[0], 2 * landing);
    excite_changed_at.delete();
    check_value("settings landed", settled_at.size(), 1);
    check_value("settings landing cycle", settled_at[0], 2 * landing - 1);
    settled_at.delete();
    read_expect(EXCITATION_STATUS, 0);
    read(STATUS, rdata);
    check(!rdata[9], "settings pending after the excitation landing");
    void'(expect_boundaries(first, 1024, landing));
    expect_mark(landing, 1, 1, 0, 0, 1, 1024);

    // Hold a write in the first cycle of a start for the next start
    boundary = landing + 1024;
    write_at(2 * boundary, EXCITATION, SQUARE, error);
    check(!error, "excitation write in the first cycle of a start");
    read_expect(EXCITATION_STATUS, EXCITE_HELD);
    wait_index(boundary + 1024 + 1);
    check_value("excitation changes at the next start", excite_changed_at.size(), 1);
    check_value("excitation change at the next start", excite_changed_at[0],
                2 * (boundary + 1024));
    excite_changed_at.delete();
    check_value("settings landing at the next start", settled_at[0], 2 * (boundary + 1024) - 1);
    settled_at.delete();
    read_expect(EXCITATION_STATUS, SQUARE);
    expect_mark(boundary, 1, 1, 0, 0, 0, 1024);
    expect_mark(boundary + 1024, 1, 1, 0, 0, 1, 1024);
    first = boundary + 1024;
    check_marks("excitation setting");

    // Commit a plan alone, which restages the active bank at N_ACTIVE with the dither
    seed = 32'h9E37_79B9;
    expect_reject(1'b1, PLAN_NEXT_SEED, 0, 4'hF, E_VALUE);
    write_ok(PLAN_NEXT, 1);
    write_ok(PLAN_NEXT_SEED, seed);
    read_expect(PLAN_NEXT, 1);
    read_expect(PLAN_NEXT_SEED, seed);
    boundary = boundary_ahead(first, 1024, 0);
    commit_cycle = 2 * (boundary - 4) - TONES - PIPE_TAIL - 1;
    write_at(commit_cycle, COMMIT, PLAN, error);
    check(!error, "commit with PLAN alone");
    read(STATUS, rdata);
    check(rdata[3] && !rdata[7] && !rdata[8], "plan commit pending with neither swap nor new N");
    read_expect(N_PENDING, 1024);
    read_expect(PLAN_ACTIVE, 0);
    plan_enable = 1'b1;
    plan_seed = seed;
    check_staging("plan commit", commit_cycle, 1, 1024);
    void'(expect_boundaries(first, 1024, boundary));
    expect_mark(boundary, 1, 1, 0, 1, 1, 1024);
    first = boundary;
    wait_index(first + 1);
    check_marks("plan commit");
    check_lanes("plan landing", 1, 1024);
    read_expect(PLAN_ACTIVE, 1);
    read_expect(PLAN_ACTIVE_SEED, seed);
    read(STATUS, rdata);
    check(!rdata[3], "change pending after the plan landing");

    // Keep the plan in force through a commit without PLAN
    write_ok(PLAN_NEXT, 0);
    write_ok(N_NEXT, 1040);
    boundary = boundary_ahead(first, 1024, 0);
    commit_cycle = 2 * (boundary - 4) - TONES - PIPE_TAIL - 1;
    write_at(commit_cycle, COMMIT, NEW_N, error);
    check(!error, "commit with NEW_N under a plan");
    check_staging("commit under a plan", commit_cycle, 1, 1040);
    void'(expect_boundaries(first, 1024, boundary));
    expect_mark(boundary, 1, 1, 0, 1, 1, 1040);
    first = boundary;
    wait_index(first + 1);
    check_marks("commit under a plan");
    check_lanes("landing under a plan", 1, 1040);
    read_expect(PLAN_ACTIVE, 1);
    read_expect(PLAN_ACTIVE_SEED, seed);

    // Accept the loop again once no excitation write is held
    write_ok(TRACK_MODE, RUN);
    write_ok(TRACK_MODE, 0);
  endtask

  initial begin
    name = (TONES > 64) ? "product" : "small";
    done = 1'b0;
    rst_n = 1'b0;
    apb_req = '0;
    events = '0;
    fe_status.dc_re = 32'(signed'(-32'sd123456));
    fe_status.dc_im = 32'h0765_4321;
    void'($urandom(SEED));
    forget();
    repeat (3) step();

    test_reset_values();
    test_read_write();
    test_errors();
    test_counters();
    test_table();
    test_staging();
    test_sequencer();
    test_count_high();
    test_settings();
    test_sweep();
    test_sweep_stops();
    test_pps_page();
    test_track_page();
    test_track_loop();
    test_capture_page();
    test_capture_setting();
    test_excitation_plan();

    $display("tb_regs %s: done", name);
    done = 1'b1;
  end

  /* verilator lint_on WIDTHEXPAND */

endmodule
