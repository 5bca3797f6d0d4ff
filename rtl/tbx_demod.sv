// Demodulators and result hand-off

module tbx_demod
  import tbx_pkg::*;
#(
    parameter cfg_t CFG    = CFG_PRODUCT,
    parameter type  refs_t = struct packed {ref_sign_t [CFG.tones-1:0] sign; sideband_t sideband;},
    parameter type  req_t  = anly_out_t,
    parameter type  rsp_t  = rec_t
) (
    input  logic       clk,
    input  logic       rst_n,
    input  tick_t      tick,
    input  refs_t      refs,
    input  req_t       anly,
    input  desc_push_t desc_push,
    input  time_flush_t flush,
    output logic       frame_ready,
    input  logic       frame_take,
    output rsp_t       rec,
    output logic       drop_event,
    output logic       abort_event,
    output logic       saturated_event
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

  typedef struct packed {
    logic                       sat;
    logic signed [ACC_BITS-1:0] q;
    logic signed [ACC_BITS-1:0] i;
  } result_t;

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
  logic                              next_first;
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
  logic                              pend_drained;
  logic                              pend_flagged;
  logic                              complete;
  logic                              drop;
  result_t                           drain_low;
  result_t                           drain_high;
  logic                              drain_active;
  logic                              drain_done;
  logic                              drain_saturated;
  logic                              read_done;
  logic        [DESC_COUNT_BITS-1:0] discard_left;
  logic                              discard_now;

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
      .next_first(next_first),
      .count(desc_count)
  );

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
          format: 1'b0
      };
    end
    if (flags_final) begin
      bank_hdr[pend_bank].win_flags[FLAG_OVERRANGE] <= close_overrange;
      bank_hdr[pend_bank].win_flags[FLAG_CLIP]      <= close_clip;
      bank_hdr[pend_bank].win_flags[FLAG_RECONFIG]  <= close_reconfig || marker.abort_win
          || flush.discard;
    end
  end

  // Accumulators and dump registers
  tbx_demod_acc #(
      .CFG  (CFG),
      .req_t(chan_word_t),
      .rsp_t(result_t)
  ) u_acc (
      .clk           (clk),
      .rst_n         (rst_n),
      .load_terms    (step),
      .chan          (anly.chan),
      .sign          (refs.sign),
      .cmd_clear     (step && marker.start),
      .cmd_accumulate(cmd_accumulate),
      .cmd_dump      (finish_step),
      .drain_shift   (drain_active),
      .drain_low     (drain_low),
      .drain_high    (drain_high)
  );

  // Bank selection
  assign fill_bank   = bank_state[0] != BANK_FREE;
  assign wait_bank   = bank_state[1] == BANK_WAIT;
  assign any_wait    = (bank_state[0] == BANK_WAIT) || (bank_state[1] == BANK_WAIT);
  assign frame_ready = any_wait;
  assign take        = frame_take && any_wait;
  assign complete    = pend_active && pend_drained && pend_flagged;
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
      pend_drained    <= 1'b0;
      pend_flagged    <= 1'b0;
      drop_event      <= 1'b0;
      saturated_event <= 1'b0;
    end else begin
      bank_state      <= bank_state_next;
      drop_event      <= drop;
      saturated_event <= drain_done && drain_saturated;
      if (finish_step) begin
        pend_active  <= 1'b1;
        pend_bank    <= fill_bank;
        pend_drained <= 1'b0;
        pend_flagged <= 1'b0;
      end else if (complete) begin
        pend_active <= 1'b0;
      end else begin
        pend_drained <= pend_drained || drain_done;
        pend_flagged <= pend_flagged || flags_final;
      end
    end
  end

  // Result banks and reader
  tbx_result_buf #(
      .CFG  (CFG),
      .req_t(result_t),
      .rsp_t(rsp_t)
  ) u_result_buf (
      .clk            (clk),
      .rst_n          (rst_n),
      .drain_start    (finish_step),
      .drain_bank     (fill_bank),
      .drain_low      (drain_low),
      .drain_high     (drain_high),
      .drain_active   (drain_active),
      .drain_done     (drain_done),
      .drain_saturated(drain_saturated),
      .read_start     (take),
      .read_bank      (wait_bank),
      .read_hdr       (bank_hdr[wait_bank]),
      .read_done      (read_done),
      .rec            (rec)
  );

`ifndef SYNTHESIS
  logic [$clog2(TONES)-1:0] records_seen;
  logic                     streaming;
  logic                     tick_unused;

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
