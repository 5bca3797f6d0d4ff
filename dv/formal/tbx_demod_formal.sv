// Result hand-off proof harness

module tbx_demod_formal
  import tbx_pkg::*;
#(
    parameter int unsigned TONES = 16
) (
    input logic       clk,
    input logic       rst_n,
    input logic       start_in,
    input logic       finish_in,
    input logic       abort_in,
    input logic       clip_in,
    input desc_push_t desc_push,
    input logic       frame_take
);

  localparam cfg_t CFG = '{tones: TONES, taps: 8, delay_depth: 256, desc_depth: 4, event_max: 16};
  localparam int unsigned DEPTH = CFG.desc_depth;
  localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1);
  localparam int unsigned TONE_BITS = $clog2(TONES);
  // Shortest window of the proof, far below N_MIN, so every legal length is covered
  // It must still outlast a drain and the read of the frame before it, at least 61 channel samples
  // at 16 tones, as every legal length does.
  localparam int unsigned WINDOW_MIN = 64;
  localparam int unsigned SPAN_BITS = $clog2(WINDOW_MIN + 1);
  localparam int unsigned TRACK_LATENCY = LAT_TRACK;

  typedef struct packed {
    ref_sign_t [TONES-1:0] sign;
    sideband_t             sideband;
  } refs_t;

  typedef enum logic [1:0] {
    BANK_FREE = 2'd0,
    BANK_FILL = 2'd1,
    BANK_WAIT = 2'd2,
    BANK_READ = 2'd3
  } bank_state_e;

  tick_t                tick;
  refs_t                refs;
  anly_out_t            anly;
  logic                 drain_soon;
  drain_pair_t          drain;
  frame_hdr_t           drain_hdr;
  logic [2:0]           loop_marks    [TRACK_LATENCY];
  track_pair_t          track_in;
  track_discard_t       discard;
  logic                 frame_ready;
  frame_hdr_t           frame_hdr;
  rec_t                 rec;
  logic                 drop_event;
  logic                 abort_event;
  logic                 saturated_event;
  logic                 started = 1'b0;
  logic                 cs_first;
  logic                 win_open;
  logic [SPAN_BITS-1:0] span;
  logic                 streaming;
  logic [TONE_BITS-1:0] records;
  logic [1:0]           drained;
  logic [1:0]           last_read;
  logic                 last_read_done;

  tbx_demod #(
      .CFG          (CFG),
      .refs_t       (refs_t),
      .TRACK_LATENCY(TRACK_LATENCY)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .tick           (tick),
      .refs           (refs),
      .anly           (anly),
      .desc_push      (desc_push),
      .flush          ('0),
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

  // Return the drained pairs after the loop's latency
  // Only their markers travel, because no property reads the data.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < TRACK_LATENCY; k++) loop_marks[k] <= '0;
    end else begin
      loop_marks[0] <= {drain.valid, drain.first, drain.last};
      for (int k = 1; k < TRACK_LATENCY; k++) loop_marks[k] <= loop_marks[k-1];
    end
  end

  assign track_in = '{
          valid: loop_marks[TRACK_LATENCY-1][2],
          first: loop_marks[TRACK_LATENCY-1][1],
          last: loop_marks[TRACK_LATENCY-1][0],
          high: '0,
          low: '0
      };

  // Reset once at the start
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  // Two cycles per channel sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cs_first <= 1'b1;
    else cs_first <= !cs_first;
  end

  // Leave the data free, it does not reach the properties
  assign tick = '{count: '0, cs_first: cs_first, parity: 1'b0, load: 1'b0, settled: 1'b1};
  assign refs.sign = '0;
  assign refs.sideband = '{clip: clip_in, abort_win: abort_in, start: start_in, finish: finish_in};
  assign anly = '0;

  // Markers as the sequencer issues them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_open <= 1'b0;
      span     <= '0;
    end else if (cs_first) begin
      if (start_in) begin
        win_open <= 1'b1;
        span     <= SPAN_BITS'(1);
      end else if (finish_in || abort_in) begin
        win_open <= 1'b0;
      end else if (win_open && span != SPAN_BITS'(WINDOW_MIN)) begin
        span <= span + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!(finish_in && abort_in));
      assume (!abort_in || start_in);
      assume (!(finish_in || abort_in) || win_open);
      assume (!finish_in || span == SPAN_BITS'(WINDOW_MIN));
      assume (!start_in || !win_open || finish_in || abort_in);
      assume (!(cs_first && (finish_in || abort_in)) || dut.desc_count != '0);
      assume (!(cs_first && start_in) || dut.desc_count > COUNT_BITS'(finish_in || abort_in));
      assume (!desc_push.push || dut.desc_count != COUNT_BITS'(DEPTH));
    end
  end

  // Take only a waiting frame and only between frames
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streaming <= 1'b0;
      records   <= '0;
    end else begin
      if (frame_take) begin
        streaming <= 1'b1;
      end else if (rec.valid && rec.last) begin
        streaming <= 1'b0;
      end
      if (rec.valid) begin
        records <= records + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) assume (!frame_take || (frame_ready && !streaming));
  end

  // Banks whose drain has completed since their last finish
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (dut.finish_step && dut.fill_bank == 1'(bank)) begin
          drained[bank] <= 1'b0;
        end else if (dut.drain_done && dut.u_result_buf.drain_bank_q == 1'(bank)) begin
          drained[bank] <= 1'b1;
        end
      end
    end
  end

  // Banks being read in the cycle before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_read      <= '0;
      last_read_done <= 1'b0;
    end else begin
      last_read[0]   <= dut.bank_state[0] == BANK_READ;
      last_read[1]   <= dut.bank_state[1] == BANK_READ;
      last_read_done <= dut.read_done;
    end
  end

  logic drain_active;
  logic read_active;
  logic drain_bank;
  logic read_bank;

  assign drain_active = dut.u_result_buf.drain_active;
  assign read_active  = dut.u_result_buf.read_active;
  assign drain_bank   = dut.u_result_buf.drain_bank_q;
  assign read_bank    = dut.u_result_buf.read_bank_q;

  // Follow the drain and the read from the last finish and the last take
  // A finish is followed by 36 channel samples of open flags, the drain's lead, its pairs and the
  // loop's latency. Both counters rest at a value past every step they follow.
  localparam int unsigned PAIRS = TONES / 2;
  localparam int unsigned CLOSE_SPAN = FLAG_REACH_AFTER;
  localparam int unsigned SOON_LEAD = 4;
  localparam int unsigned DRAIN_START = 2 * CLOSE_SPAN;
  localparam int unsigned SOON_AT = DRAIN_START - SOON_LEAD;
  localparam int unsigned COMPLETE = DRAIN_START + PAIRS + TRACK_LEAD;
  localparam int unsigned WRITE_FIRST = DRAIN_START + TRACK_LATENCY + 1;
  localparam int unsigned SINCE_REST = 255;
  localparam int unsigned SINCE_BITS = 8;
  localparam int unsigned TAKEN_REST = 31;
  localparam int unsigned TAKEN_BITS = 5;
  localparam int unsigned READ_SPAN = TONES + 1;

  logic [SINCE_BITS-1:0] since;
  logic [TAKEN_BITS-1:0] taken;
  logic                  pend;
  logic                  other;
  int unsigned           age;
  int unsigned           read_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since <= SINCE_BITS'(SINCE_REST);
      taken <= TAKEN_BITS'(TAKEN_REST);
    end else begin
      if (dut.finish_step) begin
        since <= SINCE_BITS'(1);
      end else if (since != SINCE_BITS'(SINCE_REST)) begin
        since <= since + 1'b1;
      end
      if (frame_take && frame_ready) begin
        taken <= TAKEN_BITS'(1);
      end else if (taken != TAKEN_BITS'(TAKEN_REST)) begin
        taken <= taken + 1'b1;
      end
    end
  end

  assign pend     = dut.pend_bank;
  assign other    = !dut.pend_bank;
  assign age      = 32'(since);
  assign read_age = 32'(taken);

  // Drain markers of a cycle after the finish
  function automatic logic [2:0] marks_at(int unsigned at);
    return {at >= DRAIN_START && at < DRAIN_START + PAIRS, at == DRAIN_START,
            at == DRAIN_START + PAIRS - 1};
  endfunction

  // Helpers for the induction
  always_comb begin
    if (rst_n) begin
      p_since_range : assert (since != '0);
      p_sample_parity : assert (age == SINCE_REST || cs_first == !since[0]);
      p_span_since : assert (!win_open || (span != '0 && span <= SPAN_BITS'(WINDOW_MIN)
          && 2 * 32'(span) <= age + 1));
      p_window_follows : assert (win_open == dut.win_open);
      p_pend_follows : assert (dut.pend_active == (age <= COMPLETE));
      p_fill_follows : assert (age <= COMPLETE
          ? (dut.bank_state[pend] == BANK_FILL && dut.bank_state[other] != BANK_FILL)
          : (dut.bank_state[0] != BANK_FILL && dut.bank_state[1] != BANK_FILL));
      p_other_not_waiting : assert (age <= COMPLETE || dut.bank_state[other] != BANK_WAIT);
      p_one_waiting : assert (!(dut.bank_state[0] == BANK_WAIT && dut.bank_state[1] == BANK_WAIT));
      p_close_follows : assert (32'(dut.close_left)
          == (age <= DRAIN_START ? CLOSE_SPAN + 1 - (age + 1) / 2 : 0));
      p_soon_follows : assert (32'(dut.soon_left)
          == (age > SOON_AT && age <= DRAIN_START ? DRAIN_START + 1 - age : 0));
      p_drain_follows : assert (dut.draining == (age > DRAIN_START && age <= COMPLETE)
          && (!dut.draining || 32'(dut.drain_cycle) == age - DRAIN_START));
      p_drained_follows : assert (age > COMPLETE || drained[pend] == (age > WRITE_FIRST + PAIRS));
      p_waiting_drained : assert ((dut.bank_state[0] != BANK_WAIT || drained[0])
          && (dut.bank_state[1] != BANK_WAIT || drained[1]));
      p_write_follows : assert (drain_active == (age >= WRITE_FIRST && age < WRITE_FIRST + PAIRS)
          && (!drain_active || drain_bank == pend));
      p_one_read : assert (!(dut.bank_state[0] == BANK_READ && dut.bank_state[1] == BANK_READ));
      p_read_follows : assert ((dut.bank_state[0] == BANK_READ || dut.bank_state[1] == BANK_READ)
          == (read_age >= 1 && read_age <= READ_SPAN));
      p_reader_follows : assert (read_active == (read_age >= 1 && read_age <= TONES)
          && (!read_active || (dut.bank_state[read_bank] == BANK_READ
              && 32'(dut.u_result_buf.read_tone) == read_age - 1)));
      p_streaming_follows : assert (streaming == (read_age >= 1 && read_age <= READ_SPAN + 1));
      p_records_follow : assert (32'(records)
          == (read_age >= 3 && read_age <= READ_SPAN + 1 ? read_age - 3 : 0));
      p_other_read_early : assert (dut.bank_state[other] != BANK_READ
          || age <= read_age + COMPLETE);
    end
  end

  for (genvar stage = 0; stage < TRACK_LATENCY; stage++) begin : g_marks
    always_comb begin
      if (rst_n) begin
        p_marks_follow : assert (loop_marks[stage]
            == (age >= stage + 1 ? marks_at(age - stage - 1) : 3'b000));
      end
    end
  end

  // Properties

  always_comb begin
    if (rst_n) begin
      p_drain_read_apart : assert (!(drain_active && read_active) || drain_bank != read_bank);
      p_drain_owns_bank : assert (!drain_active || dut.bank_state[drain_bank] == BANK_FILL);
      p_read_owns_bank : assert (!read_active || dut.bank_state[read_bank] == BANK_READ);
      p_offer_after_drain : assert (!frame_ready || drained[dut.wait_bank]);
      p_finish_finds_bank : assert (!dut.finish_step || dut.bank_state[0] == BANK_FREE
          || dut.bank_state[1] == BANK_FREE);
      p_read_kept_0 : assert (!(last_read[0] && !last_read_done) || dut.bank_state[0] == BANK_READ);
      p_read_kept_1 : assert (!(last_read[1] && !last_read_done) || dut.bank_state[1] == BANK_READ);
      p_records_taken : assert (!rec.valid || streaming);
      p_records_whole : assert (!rec.valid || (rec.first == (records == '0)
          && rec.last == (records == TONE_BITS'(TONES - 1))));
    end
  end

endmodule
