// Demodulators and result hand-off

module tbx_demod
  import tbx_pkg::*;
#(
    parameter cfg_t CFG    = CFG_PRODUCT,
    parameter type  refs_t = struct packed {ref_sign_t [CFG.tones-1:0] sign; sideband_t sideband;},
    parameter type  req_t  = anly_out_t,
    parameter type  rsp_t  = rec_t,
    parameter int unsigned TRACK_LATENCY = LAT_TRACK
) (
    input  logic           clk,
    input  logic           rst_n,
    input  tick_t          tick,
    input  refs_t          refs,
    input  req_t           anly,
    input  desc_push_t     desc_push,
    input  time_flush_t    flush,
    output logic           drain_soon,
    output drain_pair_t    drain,
    output frame_hdr_t     drain_hdr,
    input  track_pair_t    track_in,
    output track_discard_t discard,
    output logic           frame_ready,
    output frame_hdr_t     frame_hdr,
    input  logic           frame_take,
    output rsp_t           rec,
    output logic           drop_event,
    output logic           abort_event,
    output logic           saturated_event
);

  localparam int unsigned TONES = CFG.tones;
  localparam int unsigned BANKS = 2;
  localparam int unsigned DESC_COUNT_BITS = $clog2(CFG.desc_depth + 1);
  localparam int unsigned CLIP_AGE_BITS = $clog2(FLAG_REACH_BEFORE + 1);
  localparam int unsigned CLOSE_BITS = $clog2(FLAG_REACH_AFTER + 1);
  localparam logic [CLIP_AGE_BITS-1:0] CLIP_AGE_LIMIT = CLIP_AGE_BITS'(FLAG_REACH_BEFORE);
  localparam logic [CLOSE_BITS-1:0] CLOSE_SPAN = CLOSE_BITS'(FLAG_REACH_AFTER);
  localparam logic [CLOSE_BITS-1:0] CLOSE_LAST = CLOSE_BITS'(1);
  localparam int unsigned READ_LATENCY = 3;

  // Drain timing in cycles from its first pair
  localparam int unsigned PAIRS = TONES / 2;
  localparam int unsigned READY_CYCLE = PAIRS + TRACK_LEAD;
  localparam int unsigned DRAIN_CYCLE_BITS = $clog2(READY_CYCLE + 1);
  localparam logic [DRAIN_CYCLE_BITS-1:0] LAST_PAIR = DRAIN_CYCLE_BITS'(PAIRS - 1);
  localparam logic [DRAIN_CYCLE_BITS-1:0] READY_AT = DRAIN_CYCLE_BITS'(READY_CYCLE);
  // The last pair is written into its bank PAIRS + TRACK_LATENCY cycles after the drain starts.
  // The write must be seen done two cycles later, by the cycle in which the window completes.
  localparam int unsigned TRACK_LATENCY_MAX = TRACK_LEAD - 2;
  localparam int unsigned SOON_LEAD = 4;
  localparam int unsigned SOON_BITS = $clog2(SOON_LEAD + 1);
  localparam logic [CLOSE_BITS-1:0] CLOSE_SOON = CLOSE_BITS'(SOON_LEAD / 2 + 1);

  // Size the discard queue for the restarts that fit into one drain's hold, plus a full
  // descriptor FIFO at a counter load. Restarts are at least DELAY_MIN + START_GUARD + 1 channel
  // samples apart, and a drain holds discards for up to HOLD_SAMPLES channel samples.
  localparam int unsigned HOLD_SAMPLES = FLAG_REACH_AFTER + TONES / 4 + TRACK_LEAD / 2 + 1;
  localparam int unsigned HELD_ABORTS = HOLD_SAMPLES / (DELAY_MIN + START_GUARD + 1) + 1;
  localparam int unsigned DISCARD_DEPTH = 2 ** $clog2(HELD_ABORTS + CFG.desc_depth);
  localparam int unsigned DISCARD_POINTER_BITS = $clog2(DISCARD_DEPTH);
  localparam int unsigned DISCARD_COUNT_BITS = $clog2(DISCARD_DEPTH + 1);

  typedef logic [DRAIN_CYCLE_BITS-1:0] drain_cycle_t;
  typedef logic [DISCARD_POINTER_BITS-1:0] discard_pointer_t;
  typedef logic [DISCARD_COUNT_BITS-1:0] discard_count_t;

  typedef enum logic [1:0] {
    BANK_FREE = 2'd0,
    BANK_FILL = 2'd1,
    BANK_WAIT = 2'd2,
    BANK_READ = 2'd3
  } bank_state_e;

  sideband_t                         marker;
  logic                              step;
  logic                              ends;
  logic                              finish_step;
  logic                              abort_step;
  logic                              clip_recent;
  logic                              flags_final;
  desc_t                             desc_head;
  // Only the landing tag of the entry behind the head is used
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t                             desc_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              next_first;
  logic                              next_land;
  logic        [DESC_COUNT_BITS-1:0] desc_count;
  logic                              win_open;
  logic                              win_overrange;
  logic                              win_clip;
  logic        [  CLIP_AGE_BITS-1:0] clip_age;
  logic        [       SEQ_BITS-1:0] seq;
  logic        [     CLOSE_BITS-1:0] close_left;
  logic                              close_overrange;
  logic                              close_clip;
  logic                              close_reconfig;
  logic                              cmd_accumulate;
  bank_state_e                       bank_state      [BANKS];
  bank_state_e                       bank_state_next [BANKS];
  frame_hdr_t                        bank_hdr        [BANKS];
  logic                              fill_bank;
  logic                              wait_bank;
  logic                              any_wait;
  logic                              take;
  logic                              pend_active;
  logic                              pend_bank;
  logic                              complete;
  logic                              drop;
  logic        [                2:0] flags_now;
  logic        [      SOON_BITS-1:0] soon_left;
  logic                              drain_start;
  logic                              draining;
  drain_cycle_t                      drain_cycle;
  logic                              drain_valid;
  track_tag_t                        drain_tag;
  logic                              drain_after_land;
  logic        [                2:0] drain_flags;
  acc_result_t                       dump_low;
  acc_result_t                       dump_high;
  logic                              drain_active;
  logic                              drain_done;
  logic                              drain_saturated;
  logic                              read_done;
  logic        [DESC_COUNT_BITS-1:0] discard_left;
  logic                              discard_now;
  logic                              discard_in;
  logic                              discard_release;
  logic                              discard_push;
  logic                              discard_pop;
  track_tag_t                        discard_slot    [DISCARD_DEPTH];
  discard_pointer_t                  discard_write;
  discard_pointer_t                  discard_read;
  discard_count_t                    discard_count;

  // Markers of this index, acted on in its first cycle
  // After a counter load the sideband still in the loop belongs to the old phase, so it is held
  // off until tbx_time releases it.
  assign marker      = flush.hold ? '0 : refs.sideband;
  assign step        = tick.cs_first;
  assign ends        = marker.finish || marker.abort_win;
  assign finish_step = step && marker.finish;
  assign abort_step  = step && marker.abort_win;
  assign clip_recent = clip_age < CLIP_AGE_LIMIT;
  assign flags_final = step && (close_left == CLOSE_LAST);

  // Descriptors
  tbx_desc_fifo #(
      .CFG  (CFG),
      .req_t(desc_push_t),
      .rsp_t(desc_t)
  ) u_desc_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(desc_push),
      .pop((step && ends) || discard_now),
      .head(desc_head),
      .next(desc_next),
      .next_first(next_first),
      .count(desc_count)
  );

  assign next_land = (desc_count > DESC_COUNT_BITS'(1)) && desc_next.tag.land;

  // Pop the descriptors of the windows a counter load discards, one per cycle
  assign discard_now = flush.discard ? (desc_count != '0) : (discard_left != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_left <= '0;
    end else if (flush.discard) begin
      discard_left <= desc_count - DESC_COUNT_BITS'(discard_now);
    end else if (discard_now) begin
      discard_left <= discard_left - 1'b1;
    end
  end

  // Hand discarded windows to the loop in the order they started
  // A discard that comes while a completed window waits for its drain, or is being drained, is
  // queued until the cycle after that drain's last cycle.
  assign discard_in      = abort_step || discard_now;
  assign discard_release = !pend_active || complete;
  assign discard_pop     = discard_release && (discard_count != '0);
  assign discard_push    = discard_in && !(discard_release && (discard_count == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_write <= '0;
      discard_read  <= '0;
      discard_count <= '0;
      discard       <= '0;
    end else begin
      if (discard_push) begin
        discard_write <= discard_write + 1'b1;
      end
      if (discard_pop) begin
        discard_read <= discard_read + 1'b1;
      end
      discard_count <= discard_count + DISCARD_COUNT_BITS'(discard_push)
          - DISCARD_COUNT_BITS'(discard_pop);

      discard.valid <= discard_release && (discard_in || (discard_count != '0));
      discard.win   <= '{
          tag: discard_pop ? discard_slot[discard_read] : desc_head.tag,
          after_land: 1'b0,
          win_flags: '0
      };
    end
  end

  always_ff @(posedge clk) begin
    if (discard_push) begin
      discard_slot[discard_write] <= desc_head.tag;
    end
  end

  // Window sequencing and flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_accumulate  <= 1'b0;
      abort_event     <= 1'b0;
      win_open        <= 1'b0;
      win_overrange   <= 1'b0;
      win_clip        <= 1'b0;
      clip_age        <= CLIP_AGE_LIMIT;
      seq             <= '0;
      close_left      <= '0;
      close_overrange <= 1'b0;
      close_clip      <= 1'b0;
      close_reconfig  <= 1'b0;
    end else begin
      // A load that shortens the channel sample to one cycle would put the accumulate step in
      // a first cycle, so the sample before the load is not accumulated. Its window is
      // discarded anyway.
      cmd_accumulate <= step && (marker.start || (win_open && !ends)) && !flush.load
          && !flush.discard;
      abort_event    <= abort_step || discard_now;

      if (step) begin
        win_open <= marker.start || (win_open && !ends);

        // Track the distance to the last clip bit
        if (marker.clip) begin
          clip_age <= '0;
        end else if (clip_recent) begin
          clip_age <= clip_age + 1'b1;
        end

        // Flags of the open window
        if (marker.start) begin
          win_overrange <= anly.ovr;
          win_clip      <= marker.clip || clip_recent;
        end else if (win_open && !ends) begin
          win_overrange <= win_overrange || anly.ovr;
          win_clip      <= win_clip || marker.clip;
        end

        // Flags of the window that finished, open for a while after
        if (marker.finish) begin
          seq             <= seq + 1'b1;
          close_left      <= CLOSE_SPAN;
          close_overrange <= win_overrange;
          close_clip      <= win_clip || marker.clip;
          close_reconfig  <= desc_head.first || !marker.start || next_first;
        end else if (close_left != '0) begin
          close_left     <= close_left - 1'b1;
          close_clip     <= close_clip || marker.clip;
          close_reconfig <= close_reconfig || marker.abort_win;
        end
      end

      // Drop the open window at a counter load and mark the one still closing
      if (flush.discard) begin
        win_open <= 1'b0;
        if (close_left != '0) begin
          close_reconfig <= 1'b1;
        end
      end
    end
  end

  // Frame headers
  always_ff @(posedge clk) begin
    if (finish_step) begin
      bank_hdr[fill_bank] <= '{
          seq: seq,
          epoch: desc_head.epoch,
          timestamp: desc_head.timestamp,
          n: desc_head.n,
          win_flags: '0,
          sweep: desc_head.sweep,
          first: desc_head.first,
          format: desc_head.tag.track,
          capture: desc_head.capture
      };
    end
    if (flags_final) begin
      bank_hdr[pend_bank].win_flags[2:0] <= flags_now;
    end
  end

  // Header of the window being drained, with its final flags from the first pair on
  // The flags bypass the bank header in the cycle they become final, as they do on the drain.
  always_comb begin
    drain_hdr = bank_hdr[pend_bank];
    if (flags_final) begin
      drain_hdr.win_flags[2:0] = flags_now;
    end
  end

  // Final flags, which take an abort or a counter load in their last cycle
  assign flags_now[FLAG_OVERRANGE] = close_overrange;
  assign flags_now[FLAG_CLIP]      = close_clip;
  assign flags_now[FLAG_RECONFIG]  = close_reconfig || marker.abort_win || flush.discard;

  // Announce the drain four cycles ahead
  // The drain starts exactly SOON_LEAD cycles after the announcement, even when a counter load
  // shortens a channel sample in between and the flags become final a cycle early, so the loop
  // can rely on the lead for its own memory.
  assign drain_soon = step && (close_left == CLOSE_SOON);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soon_left <= '0;
    end else if (drain_soon) begin
      soon_left <= SOON_BITS'(SOON_LEAD);
    end else if (soon_left != '0) begin
      soon_left <= soon_left - 1'b1;
    end
  end

  assign drain_start = soon_left == SOON_BITS'(1);

  // Count the drain from its first pair to the cycle before its frame is offered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draining    <= 1'b0;
      drain_cycle <= '0;
    end else if (drain_start) begin
      draining    <= 1'b1;
      drain_cycle <= DRAIN_CYCLE_BITS'(1);
    end else if (draining) begin
      draining    <= drain_cycle != READY_AT;
      drain_cycle <= drain_cycle + 1'b1;
    end
  end

  assign drain_valid = drain_start || (draining && (drain_cycle <= LAST_PAIR));

  // Window as the loop sees it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_tag        <= '0;
      drain_after_land <= 1'b0;
      drain_flags      <= '0;
    end else begin
      if (finish_step) begin
        drain_tag        <= desc_head.tag;
        drain_after_land <= marker.start && next_land;
      end
      if (flags_final) begin
        drain_flags <= flags_now;
      end
    end
  end

  assign drain = '{
          valid: drain_valid,
          first: drain_start,
          last: draining && (drain_cycle == LAST_PAIR),
          win: '{
              tag: drain_tag,
              after_land: drain_after_land,
              win_flags: flags_final ? flags_now : drain_flags
          },
          high: dump_high,
          low: dump_low
      };

  // Accumulators and dump registers
  tbx_demod_acc #(
      .CFG  (CFG),
      .req_t(chan_word_t),
      .rsp_t(acc_result_t)
  ) u_acc (
      .clk           (clk),
      .rst_n         (rst_n),
      .load_terms    (step),
      .chan          (anly.chan),
      .sign          (refs.sign),
      .cmd_clear     (step && marker.start),
      .cmd_accumulate(cmd_accumulate),
      .cmd_dump      (finish_step),
      .drain_shift   (drain_valid),
      .drain_low     (dump_low),
      .drain_high    (dump_high)
  );

  // Bank selection
  assign fill_bank   = bank_state[0] != BANK_FREE;
  assign wait_bank   = bank_state[1] == BANK_WAIT;
  assign any_wait    = (bank_state[0] == BANK_WAIT) || (bank_state[1] == BANK_WAIT);
  assign frame_ready = any_wait;
  assign frame_hdr   = bank_hdr[wait_bank];
  assign take        = frame_take && any_wait;
  assign complete    = draining && (drain_cycle == READY_AT);
  assign drop        = complete && any_wait && !take;

  // Next bank states
  always_comb begin
    bank_state_next = bank_state;
    if (read_done) begin
      for (int b = 0; b < BANKS; b++) begin
        if (bank_state[b] == BANK_READ) begin
          bank_state_next[b] = BANK_FREE;
        end
      end
    end
    if (take) begin
      bank_state_next[wait_bank] = BANK_READ;
    end else if (drop) begin
      bank_state_next[wait_bank] = BANK_FREE;
    end
    if (complete) begin
      bank_state_next[pend_bank] = BANK_WAIT;
    end
    if (finish_step) begin
      bank_state_next[fill_bank] = BANK_FILL;
    end
  end

  // Bank states and completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        bank_state[b] <= BANK_FREE;
      end
      pend_active     <= 1'b0;
      pend_bank       <= 1'b0;
      drop_event      <= 1'b0;
      saturated_event <= 1'b0;
    end else begin
      bank_state      <= bank_state_next;
      drop_event      <= drop;
      saturated_event <= drain_done && drain_saturated;
      if (finish_step) begin
        pend_active <= 1'b1;
        pend_bank   <= fill_bank;
      end else if (complete) begin
        pend_active <= 1'b0;
      end
    end
  end

  // Result banks and reader, written with the pairs as they return from the loop
  tbx_result_buf #(
      .CFG  (CFG),
      .req_t(track_pair_t),
      .rsp_t(rsp_t)
  ) u_result_buf (
      .clk            (clk),
      .rst_n          (rst_n),
      .drain_bank     (pend_bank),
      .pair           (track_in),
      .drain_active   (drain_active),
      .drain_done     (drain_done),
      .drain_saturated(drain_saturated),
      .read_start     (take),
      .read_bank      (wait_bank),
      .read_hdr       (bank_hdr[wait_bank]),
      .read_done      (read_done),
      .rec            (rec)
  );

  if (TRACK_LATENCY < 1 || TRACK_LATENCY > TRACK_LATENCY_MAX) begin : g_latency_check
    $error("tbx_demod: the loop must return the pairs 1 to %0d cycles after the drain",
           TRACK_LATENCY_MAX);
  end

`ifndef SYNTHESIS
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
  } pair_marks_t;

  logic [$clog2(TONES)-1:0] records_seen;
  logic                     streaming;
  logic                     tick_unused;
  pair_marks_t              drained        [TRACK_LATENCY];
  int unsigned              since_start;
  logic                     returned;

  // Drained pairs as they should come back from the loop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < TRACK_LATENCY; k++) begin
        drained[k] <= '0;
      end
    end else begin
      drained[0] <= '{valid: drain.valid, first: drain.first, last: drain.last};
      for (int k = 1; k < TRACK_LATENCY; k++) begin
        drained[k] <= drained[k-1];
      end
    end
  end

  // Note the last pair written since the finish
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      returned <= 1'b0;
    end else if (finish_step) begin
      returned <= 1'b0;
    end else if (drain_done) begin
      returned <= 1'b1;
    end
  end

  // Cycles since the last drain started
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start <= READY_CYCLE + 1;
    end else if (drain_start) begin
      since_start <= 1;
    end else if (since_start <= READY_CYCLE) begin
      since_start <= since_start + 1;
    end
  end

  // Records seen since the last take
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_seen <= '0;
      streaming    <= 1'b0;
    end else begin
      if (rec.valid) begin
        records_seen <= rec.last ? '0 : records_seen + 1'b1;
      end
      if (take) begin
        streaming <= 1'b1;
      end else if (rec.valid && rec.last) begin
        streaming <= 1'b0;
      end
    end
  end

  assign tick_unused = ^{tick.count, tick.parity, tick.load, tick.settled};

  a_marker_needs_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n) step && ends |-> desc_count != '0)
  else $error("finish or abort with an empty descriptor FIFO");

  a_start_needs_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n)
    step && marker.start |-> desc_count > DESC_COUNT_BITS'(ends))
  else $error("window start without its descriptor");

  a_end_inside_window :
  assert property (@(posedge clk) disable iff (!rst_n) step && ends |-> win_open)
  else $error("finish or abort outside a window");

  a_start_outside_window :
  assert property (@(posedge clk) disable iff (!rst_n) step && marker.start |-> !win_open || ends)
  else $error("start inside an open window");

  a_finish_or_abort :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> !(marker.finish && marker.abort_win))
  else $error("finish and abort at one index");

  a_bank_free_at_finish :
  assert property (@(posedge clk) disable iff (!rst_n)
    finish_step |-> (bank_state[0] == BANK_FREE) || (bank_state[1] == BANK_FREE))
  else $error("no free result bank at finish");

  a_one_window_pending :
  assert property (@(posedge clk) disable iff (!rst_n) finish_step |-> !pend_active && (close_left == '0))
  else $error("finish while the previous window is still draining or closing");

  a_drain_into_filling_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_active |-> pend_active && (bank_state[pend_bank] == BANK_FILL))
  else $error("drain writes a bank that waits or is read");

  a_pairs_for_filling_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_valid |-> pend_active && (bank_state[pend_bank] == BANK_FILL))
  else $error("pairs leave the dump registers while their bank is not filling");

  a_drain_when_flags_final :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_start |-> pend_active && (flags_final || $past(flags_final)))
  else $error("drain started away from the cycle its window's flags became final");

  a_drain_after_soon :
  assert property (@(posedge clk) disable iff (!rst_n) drain_soon |-> ##SOON_LEAD drain_start)
  else $error("drain did not start %0d cycles after drain_soon", SOON_LEAD);

  a_drain_announced :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_start |-> $past(drain_soon, SOON_LEAD))
  else $error("drain started without drain_soon");

  a_dump_kept_until_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    finish_step |-> !draining && (soon_left == '0) && (close_left == '0))
  else $error("finish overwrites the dump registers before their drain");

  a_pairs_return :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_in.valid == drained[TRACK_LATENCY-1].valid
        && (!track_in.valid || (track_in.first == drained[TRACK_LATENCY-1].first
        && track_in.last == drained[TRACK_LATENCY-1].last)))
  else $error("pairs from the loop are not the drained pairs of %0d cycles before", TRACK_LATENCY);

  a_complete_at_ready :
  assert property (@(posedge clk) disable iff (!rst_n) complete == (since_start == READY_CYCLE))
  else $error("window completed away from %0d cycles after its drain started", READY_CYCLE);

  a_offered_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_start |-> ##(READY_CYCLE + 1) frame_ready)
  else $error("frame not offered in the cycle after its drain ended");

  a_ready_rises_at_complete :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(frame_ready) |-> $past(complete))
  else $error("frame_ready rose without a completed window");

  a_written_before_complete :
  assert property (@(posedge clk) disable iff (!rst_n) complete |-> returned)
  else $error("window completed before the loop returned its last pair");

  a_discard_held_by_drain :
  assert property (@(posedge clk) disable iff (!rst_n) discard.valid |-> $past(discard_release))
  else $error("discard handed over while a completed window before it is pending");

  a_discard_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    discard_push && !discard_pop |-> discard_count != DISCARD_COUNT_BITS'(DISCARD_DEPTH))
  else $error("discard queue overflow");

  a_discards_before_next_window :
  assert property (@(posedge clk) disable iff (!rst_n) finish_step |-> discard_count == '0)
  else $error("window finished while discards before it still wait");

  a_discard_every_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    discard_in && discard_release && (discard_count == '0) |=> discard.valid)
  else $error("discarded window not handed over in the next cycle");

  a_single_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    !((bank_state[0] == BANK_WAIT) && (bank_state[1] == BANK_WAIT)))
  else $error("two banks wait");

  a_single_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    !((bank_state[0] == BANK_READ) && (bank_state[1] == BANK_READ)))
  else $error("two banks are read");

  a_take_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) frame_take |-> frame_ready && !streaming)
  else $error("frame_take without a waiting frame or during a frame");

  a_ready_drops_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) take && !complete |=> !frame_ready)
  else $error("frame_ready held after a take");

  a_records_start :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> ##READ_LATENCY rec.valid && rec.first)
  else $error("record stream did not start after a take");

  a_record_first :
  assert property (@(posedge clk) disable iff (!rst_n) rec.valid |-> rec.first == (records_seen == '0))
  else $error("rec.first out of place");

  a_record_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec.valid |-> rec.last == (records_seen == $clog2(
      TONES
  )'(TONES - 1)))
  else $error("frame does not hold exactly TONES records");

  a_discard_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    (flush.discard || discard_left != '0) |-> !desc_push.push && flush.hold)
  else $error("descriptor pushed while a counter load discards windows");

  a_records_only_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) rec.valid |-> streaming)
  else $error("record outside a taken frame");
`endif

endmodule
