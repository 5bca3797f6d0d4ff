// Photon-pulse trigger

module tbx_pulse
  import tbx_pkg::*;
#(
    parameter cfg_t CFG = CFG_PRODUCT
) (
    input  logic            clk,
    input  logic            rst_n,
    // Only the markers, window flags and saturation bits of a pair matter.
    /* verilator lint_off UNUSEDSIGNAL */
    input  drain_pair_t     drain,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            drain_soon,
    // Only the sequence number, first-of-epoch and capture tag matter.
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_hdr_t      drain_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pulse_in_t       pulse_in,
    // The veto and coincidence settings belong to the event store, and the reduced build
    // leaves the upper tone index bits unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input  capture_ctl_t    ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            drain_start,
    output pulse_bits_t     pulse_bits,
    output event_pair_t     events,
    output capture_status_t status
);

  localparam int unsigned TONES = CFG.tones;
  localparam int unsigned TONE_BITS = $clog2(TONES);
  localparam int unsigned PAIRS = TONES / 2;
  localparam int unsigned PAIR_BITS = TONE_BITS - 1;
  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_DEPTH = PAIRS / BANKS;
  localparam int unsigned BANK_ADDR_BITS = PAIR_BITS - 1;
  localparam int unsigned LANES = 2;
  localparam int unsigned ACTIVE_BITS = $clog2(TONES + 1);

  // Pipeline stages, a pair on the drain port in cycle c is in stage s in cycle c + s
  localparam int unsigned STAGE_READ = 5;
  localparam int unsigned STAGE_STATE = 7;
  localparam int unsigned STAGE_PULSE = STAGE_MEASURE + PULSE_LEAD;
  localparam int unsigned STAGE_WRITE = 12;
  localparam int unsigned STAGE_LAST = STAGE_EVENT;
  localparam int unsigned READ_TO_WRITE = STAGE_WRITE - STAGE_READ;

  // The busy span ends at t_r, TRACK_LEAD + 1 cycles after the last pair
  localparam int unsigned LAST_TO_READY = TRACK_LEAD + 1;
  localparam int unsigned LEAD_BITS = $clog2(LAST_TO_READY + 1);

  // Words of the per-tone capture region
  localparam logic [1:0] WORD_THRESHOLD = 2'd0;
  localparam logic [1:0] WORD_ENABLE = 2'd1;
  localparam logic [1:0] WORD_BASELINE = 2'd2;
  localparam int unsigned STATE_COUNT_LSB = 8;

  // Capture state of one tone
  typedef struct packed {
    logic                            pulse_flagged;
    logic                            pulse_retuned;
    logic [AREA_BITS-1:0]            area;
    logic [PEAK_BITS-1:0]            peak;
    logic [PULSE_COUNT_BITS-1:0]     peak_pos;
    logic [EVENT_SEQ_BITS-1:0]       trigger_seq;
    logic [PULSE_COUNT_BITS-1:0]     count;
    capture_phase_e                  phase;
    logic signed [BASELINE_BITS-1:0] baseline;
  } tone_state_t;

  typedef struct packed {
    logic                      enable;
    logic [THRESHOLD_BITS-1:0] threshold;
  } tone_param_t;

  typedef tone_state_t [LANES-1:0] pair_state_t;
  typedef tone_param_t [LANES-1:0] pair_param_t;

  localparam int unsigned STATE_BITS = $bits(pair_state_t);
  localparam int unsigned PARAM_BITS = $bits(pair_param_t);

  typedef struct packed {
    logic                 valid;
    logic                 first;
    logic                 last;
    logic [PAIR_BITS-1:0] pair;
  } mark_t;

  // Window being drained, fixed from its first pair
  typedef struct packed {
    logic                      on;
    logic                      clean;
    logic [EVENT_SEQ_BITS-1:0] seq;
    capture_cfg_t              cfg;
  } window_t;

  typedef enum logic [1:0] {
    REGION_IDLE,
    REGION_CAPTURE,
    REGION_COMMIT
  } region_state_e;

  // Taking a window
  logic                                  take_drain;
  logic                                  clearing;
  window_t                               window_q;
  logic           [           PAIRS-1:0] state_valid_q;
  logic           [           PAIRS-1:0] param_valid_q;
  logic           [     ACTIVE_BITS-1:0] active_q;
  logic           [   TONE_INDEX_BITS:0] aborted_q;

  // Drain pipeline
  logic           [       PAIR_BITS-1:0] next_pair_q;
  logic           [       PAIR_BITS-1:0] entry_pair;
  mark_t                                 mark_q            [ 1:STAGE_LAST];
  logic           [           LANES-1:0] saturated_q       [1:STAGE_STATE];
  logic                                  state_valid_6;
  logic                                  param_valid_6;
  pair_state_t                           state_7;
  pair_param_t                           param_7;
  logic           [           LANES-1:0] flagged_7;
  pulse_meas_t                           meas_8            [        LANES];
  logic           [           LANES-1:0] pulse_10;
  logic           [           LANES-1:0] trigger_12;
  logic           [           LANES-1:0] ended_12;
  logic           [           LANES-1:0] truncated_12;
  logic           [PULSE_COUNT_BITS-1:0] length_12         [        LANES];
  logic signed    [   BASELINE_BITS-1:0] rounded_12        [        LANES];
  pair_state_t                           write_state;
  logic           [                 1:0] triggers;
  logic           [                 1:0] ends;
  logic           [                 1:0] truncations;

  // Busy span
  logic           [       LEAD_BITS-1:0] lead_q;
  logic                                  at_ready;
  logic                                  drain_busy_q;
  logic                                  busy;

  // Region access
  region_state_e                         region_state_q;
  logic                                  region_done_q;
  logic           [       PAIR_BITS-1:0] region_pair;
  logic                                  region_lane;
  logic                                  region_start;
  logic                                  region_commit;
  logic                                  region_done;
  logic                                  region_write;
  logic           [                 1:0] region_word_q;
  logic                                  region_lane_q;
  logic                                  region_valid_q;
  logic signed    [   BASELINE_BITS-1:0] region_baseline_q;
  capture_phase_e                        region_phase_q;
  logic           [PULSE_COUNT_BITS-1:0] region_count_q;
  logic                                  region_fresh;
  pair_state_t                           region_read_word;
  pair_param_t                           region_param_q;
  pair_param_t                           region_merged;
  tone_param_t                           region_tone_param;
  logic           [   APB_DATA_BITS-1:0] region_value;

  // State and parameter RAM banks
  logic           [           BANKS-1:0] drain_read_here;
  logic           [           BANKS-1:0] drain_write_here;
  logic           [           BANKS-1:0] region_read_here;
  logic           [           BANKS-1:0] region_write_here;
  logic           [           BANKS-1:0] state_en;
  logic           [           BANKS-1:0] param_en;
  logic           [  BANK_ADDR_BITS-1:0] state_addr        [        BANKS];
  logic           [  BANK_ADDR_BITS-1:0] param_addr        [        BANKS];
  logic           [      STATE_BITS-1:0] state_rdata       [        BANKS];
  logic           [      PARAM_BITS-1:0] param_rdata       [        BANKS];

  // Take a window from its first drained pair
  assign take_drain = drain.valid && drain.first;
  assign clearing   = take_drain && drain_hdr.first;

  // Pass the window's first pair on to the event store
  // The event store takes its drain start from here so that no gate sits between the units.
  assign drain_start = take_drain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
    end else if (take_drain) begin
      window_q.on    <= drain_hdr.capture.on;
      window_q.clean <= drain.win.win_flags == '0;
      window_q.seq   <= drain_hdr.seq[EVENT_SEQ_BITS-1:0];
      window_q.cfg   <= ctl.cfg;
    end
  end

  // Mark written pairs valid, and clear them all for a first-of-epoch window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_valid_q <= '0;
    end else begin
      if (drain_write_here != '0) begin
        state_valid_q[mark_q[STAGE_WRITE].pair] <= 1'b1;
      end
      if (clearing) begin
        state_valid_q <= '0;
      end
    end
  end

  // Count the tones in ACTIVE, so that a clearing knows its aborted pulses at once
  assign triggers = 2'(trigger_12[0]) + 2'(trigger_12[1]);
  assign ends = 2'(ended_12[0]) + 2'(ended_12[1]);
  assign truncations = 2'(truncated_12[0]) + 2'(truncated_12[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
    end else if (clearing) begin
      active_q <= '0;
    end else if (mark_q[STAGE_EVENT].valid) begin
      active_q <= active_q + ACTIVE_BITS'(triggers) - ACTIVE_BITS'(ends);
    end
  end

  // Number the pairs of the drain
  assign entry_pair = drain.first ? '0 : next_pair_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_pair_q <= '0;
    end else if (drain.valid) begin
      next_pair_q <= entry_pair + 1'b1;
    end
  end

  // Advance the pair markers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= STAGE_LAST; stage++) begin
        mark_q[stage] <= '0;
      end
    end else begin
      mark_q[1] <= '{
          valid: drain.valid,
          first: drain.valid && drain.first,
          last: drain.valid && drain.last,
          pair: entry_pair
      };
      for (int stage = 2; stage <= STAGE_LAST; stage++) begin
        mark_q[stage] <= mark_q[stage-1];
      end
    end
  end

  // Advance the saturation bits to the state stage
  always_ff @(posedge clk) begin
    saturated_q[1] <= {drain.high.sat, drain.low.sat};
    for (int stage = 2; stage <= STAGE_STATE; stage++) begin
      saturated_q[stage] <= saturated_q[stage-1];
    end
  end

  // Stage 5: read the pair's state and look up its valid bits
  always_ff @(posedge clk) begin
    state_valid_6 <= state_valid_q[mark_q[STAGE_READ].pair];
    param_valid_6 <= param_valid_q[mark_q[STAGE_READ].pair];
  end

  // Stage 6: register the state, zero where it is not valid
  always_ff @(posedge clk) begin
    state_7 <= state_valid_6 ? pair_state_t'(state_rdata[mark_q[6].pair[0]]) : '0;
    param_7 <= param_valid_6 ? pair_param_t'(param_rdata[mark_q[6].pair[0]]) : '0;
  end

  // Stage 7 to 12: trigger and follow the pulses of both tones
  assign meas_8[0] = pulse_in.low;
  assign meas_8[1] = pulse_in.high;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign flagged_7[lane] = !window_q.clean || saturated_q[STAGE_STATE][lane];

    tbx_pulse_tone u_tone (
        .clk             (clk),
        .cfg             (window_q.cfg),
        .capture_on      (window_q.on),
        .seq             (window_q.seq),
        .flagged_7       (flagged_7[lane]),
        .baseline_7      (state_7[lane].baseline),
        .phase_7         (state_7[lane].phase),
        .count_7         (state_7[lane].count),
        .trigger_seq_7   (state_7[lane].trigger_seq),
        .peak_7          (state_7[lane].peak),
        .peak_pos_7      (state_7[lane].peak_pos),
        .area_7          (state_7[lane].area),
        .pulse_flagged_7 (state_7[lane].pulse_flagged),
        .pulse_retuned_7 (state_7[lane].pulse_retuned),
        .threshold_7     (param_7[lane].threshold),
        .enable_7        (param_7[lane].enable),
        .meas_8          (meas_8[lane]),
        .pulse_10        (pulse_10[lane]),
        .trigger_12      (trigger_12[lane]),
        .ended_12        (ended_12[lane]),
        .truncated_12    (truncated_12[lane]),
        .length_12       (length_12[lane]),
        .rounded_12      (rounded_12[lane]),
        .baseline_12     (write_state[lane].baseline),
        .phase_12        (write_state[lane].phase),
        .count_12        (write_state[lane].count),
        .trigger_seq_12  (write_state[lane].trigger_seq),
        .peak_12         (write_state[lane].peak),
        .peak_pos_12     (write_state[lane].peak_pos),
        .area_12         (write_state[lane].area),
        .pulse_flagged_12(write_state[lane].pulse_flagged),
        .pulse_retuned_12(write_state[lane].pulse_retuned)
    );
  end

  // Stage 10: hand the pulse bits to the loop
  always_comb begin
    pulse_bits = '0;
    pulse_bits.valid = mark_q[STAGE_PULSE].valid;
    pulse_bits.low = mark_q[STAGE_PULSE].valid && pulse_10[0];
    pulse_bits.high = mark_q[STAGE_PULSE].valid && pulse_10[1];
  end

  // Stage 12: send the ended pulses as events, low tone first
  always_comb begin
    events = '0;
    events.valid = mark_q[STAGE_EVENT].valid;
    events.first = mark_q[STAGE_EVENT].first;
    events.last = mark_q[STAGE_EVENT].last;
    events.triggers = mark_q[STAGE_EVENT].valid ? triggers : '0;
    events.low_valid = mark_q[STAGE_EVENT].valid && ended_12[0];
    events.high_valid = mark_q[STAGE_EVENT].valid && ended_12[1];
    events.low = '{
        tone: TONE_INDEX_BITS'({mark_q[STAGE_EVENT].pair, 1'b0}),
        trigger_seq: write_state[0].trigger_seq,
        length: length_12[0],
        peak_pos: write_state[0].peak_pos,
        truncated: truncated_12[0],
        flagged: write_state[0].pulse_flagged,
        retuned: write_state[0].pulse_retuned,
        peak: write_state[0].peak,
        area: write_state[0].area,
        baseline: rounded_12[0]
    };
    events.high = '{
        tone: TONE_INDEX_BITS'({mark_q[STAGE_EVENT].pair, 1'b1}),
        trigger_seq: write_state[1].trigger_seq,
        length: length_12[1],
        peak_pos: write_state[1].peak_pos,
        truncated: truncated_12[1],
        flagged: write_state[1].pulse_flagged,
        retuned: write_state[1].pulse_retuned,
        peak: write_state[1].peak,
        area: write_state[1].area,
        baseline: rounded_12[1]
    };
  end

  // Count to t_r from the last pair
  assign at_ready = lead_q == LEAD_BITS'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_q <= '0;
    end else if (drain.valid && drain.last) begin
      lead_q <= LEAD_BITS'(LAST_TO_READY);
    end else if (lead_q != '0) begin
      lead_q <= lead_q - 1'b1;
    end
  end

  // Keep the region busy from drain_soon to t_r
  assign busy = drain_soon || drain_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_busy_q <= 1'b0;
    end else if (drain_soon) begin
      drain_busy_q <= 1'b1;
    end else if (at_ready) begin
      drain_busy_q <= 1'b0;
    end
  end

  // Serve the per-tone region: read, capture, then commit
  // An access starts only outside the busy span and completes two cycles later, so its
  // commit comes by cycle c_d - 3 at the latest and a write applies to the next drain.
  assign region_pair = ctl.region_tone[TONE_BITS-1:1];
  assign region_lane = ctl.region_tone[0];
  assign region_start = (region_state_q == REGION_IDLE) && ctl.region_access && !busy
      && !region_done_q;
  assign region_commit = region_state_q == REGION_COMMIT;
  assign region_done = region_commit;
  assign region_write = region_commit && ctl.region_write
      && ((region_word_q == WORD_THRESHOLD) || (region_word_q == WORD_ENABLE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_state_q <= REGION_IDLE;
      region_done_q  <= 1'b0;
    end else begin
      region_done_q <= region_done;
      unique case (region_state_q)
        REGION_IDLE: begin
          if (region_start) begin
            region_state_q <= REGION_CAPTURE;
          end
        end
        REGION_CAPTURE: region_state_q <= REGION_COMMIT;
        default: region_state_q <= REGION_IDLE;
      endcase
    end
  end

  assign region_read_word = pair_state_t'(state_rdata[region_pair[0]]);

  always_ff @(posedge clk) begin
    if (region_state_q == REGION_CAPTURE) begin
      region_word_q <= ctl.region_word;
      region_lane_q <= region_lane;
      region_valid_q <= state_valid_q[region_pair];
      region_baseline_q <= region_read_word[region_lane].baseline;
      region_phase_q <= region_read_word[region_lane].phase;
      region_count_q <= region_read_word[region_lane].count;
      region_param_q <= param_valid_q[region_pair] ? pair_param_t'(param_rdata[region_pair[0]])
          : '0;
    end
  end

  // Merge the written field into the pair's parameters
  always_comb begin
    region_merged = region_param_q;
    if (region_word_q == WORD_THRESHOLD) begin
      region_merged[region_lane_q].threshold = ctl.region_wdata[THRESHOLD_BITS-1:0];
    end else begin
      region_merged[region_lane_q].enable = ctl.region_wdata[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      param_valid_q <= '0;
    end else if (region_write) begin
      param_valid_q[region_pair] <= 1'b1;
    end
  end

  // Read a fresh tone as zero, whatever its baseline word holds
  assign region_fresh = !region_valid_q || ((region_phase_q == PHASE_WARMUP)
      && (region_count_q == '0));
  assign region_tone_param = region_param_q[region_lane_q];

  always_comb begin
    case (region_word_q)
      WORD_THRESHOLD: region_value = APB_DATA_BITS'(region_tone_param.threshold);
      WORD_ENABLE: region_value = APB_DATA_BITS'(region_tone_param.enable);
      WORD_BASELINE: region_value = region_fresh ? '0 : APB_DATA_BITS'(region_baseline_q);
      default:
      region_value = region_fresh ? '0 : APB_DATA_BITS'({
        region_count_q, STATE_COUNT_LSB'(region_phase_q)
      });
    endcase
  end

  // Share each bank between the drain and the region
  // The drain reads pair k from bank k mod 2 and writes it back 7 cycles later, so the
  // write-back always meets a read of the other bank. The region uses the banks only
  // outside the drain. A window with capture off neither reads nor writes the state.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign drain_read_here[bank] = mark_q[STAGE_READ].valid && window_q.on
        && (mark_q[STAGE_READ].pair[0] == 1'(bank));
    assign drain_write_here[bank] = mark_q[STAGE_WRITE].valid && window_q.on
        && (mark_q[STAGE_WRITE].pair[0] == 1'(bank));
    assign region_read_here[bank] = region_start && (region_pair[0] == 1'(bank));
    assign region_write_here[bank] = region_write && (region_pair[0] == 1'(bank));

    assign state_en[bank] = drain_read_here[bank] || drain_write_here[bank]
        || region_read_here[bank];
    assign param_en[bank] = drain_read_here[bank] || region_read_here[bank]
        || region_write_here[bank];

    always_comb begin
      if (drain_write_here[bank]) begin
        state_addr[bank] = mark_q[STAGE_WRITE].pair[PAIR_BITS-1:1];
      end else if (drain_read_here[bank]) begin
        state_addr[bank] = mark_q[STAGE_READ].pair[PAIR_BITS-1:1];
      end else begin
        state_addr[bank] = region_pair[PAIR_BITS-1:1];
      end
    end

    assign param_addr[bank] = drain_read_here[bank] ? mark_q[STAGE_READ].pair[PAIR_BITS-1:1]
        : region_pair[PAIR_BITS-1:1];

    tbx_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(STATE_BITS)
    ) u_state (
        .clk  (clk),
        .en   (state_en[bank]),
        .we   (drain_write_here[bank]),
        .addr (state_addr[bank]),
        .wdata(write_state),
        .rdata(state_rdata[bank])
    );

    tbx_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(PARAM_BITS)
    ) u_param (
        .clk  (clk),
        .en   (param_en[bank]),
        .we   (region_write_here[bank]),
        .addr (param_addr[bank]),
        .wdata(region_merged),
        .rdata(param_rdata[bank])
    );
  end

  // Register the aborted count of a clearing window
  // The count leaves in cycle c_d + 1 because clearing follows the drain input, and the path
  // from the demodulators through this unit into the register file's counter missed the clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted_q <= '0;
    end else begin
      aborted_q <= clearing ? (TONE_INDEX_BITS + 1)'(active_q) : '0;
    end
  end

  // Report to the register file
  always_comb begin
    status = '0;
    status.region_done = region_done;
    status.region_rdata = region_done ? region_value : '0;
    status.triggers = mark_q[STAGE_EVENT].valid ? triggers : '0;
    status.truncated = mark_q[STAGE_EVENT].valid ? truncations : '0;
    status.aborted = aborted_q;
  end

  // Keep the write-back an odd number of cycles after the read, and before t_r
  if (READ_TO_WRITE % 2 != 1) begin : g_even_write_back
    $error("tbx_pulse: write-back latency %0d is not odd", READ_TO_WRITE);
  end

  if (STAGE_WRITE > TRACK_LEAD) begin : g_late_write_back
    $error("tbx_pulse: write-back at stage %0d ends after t_r", STAGE_WRITE);
  end

  if (STAGE_EVENT != STAGE_WRITE) begin : g_event_stage
    $error("tbx_pulse: events at stage %0d, tones end at %0d", STAGE_EVENT, STAGE_WRITE);
  end

`ifndef SYNTHESIS
  // Gate the checks through a net of their own, so that lint sees rst_n as asynchronous only
  logic checks_off;
  assign checks_off = !rst_n;

  localparam int unsigned REGION_WAIT_MAX = TONES / 2 + 32;
  localparam longint unsigned AREA_LIMIT = 64'd1 << 29;

  logic        draining;
  logic [15:0] region_wait_q;

  always_comb begin
    draining = drain.valid;
    for (int stage = 1; stage <= STAGE_LAST; stage++) begin
      draining = draining || mark_q[stage].valid;
    end
  end

  // Count the wait of a region access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_wait_q <= '0;
    end else begin
      region_wait_q <= (ctl.region_access && !region_done) ? region_wait_q + 1'b1 : '0;
    end
  end

  a_drain_contiguous :
  assert property (@(posedge clk) disable iff (checks_off)
    drain.valid && !drain.last |=> drain.valid && !drain.first)
  else $error("tbx_pulse: gap inside a drain");

  a_drain_last_pair :
  assert property (@(posedge clk) disable iff (checks_off)
    drain.valid |-> (drain.last == (entry_pair == PAIR_BITS'(PAIRS - 1))))
  else $error("tbx_pulse: last marker away from pair %0d", PAIRS - 1);

  a_drain_announced :
  assert property (@(posedge clk) disable iff (checks_off) drain.valid && drain.first |-> $past(
      drain_soon, 4
  ))
  else $error("tbx_pulse: drain without drain_soon four cycles before");

  a_soon_followed :
  assert property (@(posedge clk) disable iff (checks_off)
    drain_soon |-> ##4 (drain.valid && drain.first))
  else $error("tbx_pulse: drain_soon without a drain four cycles later");

  a_soon_after_ready :
  assert property (@(posedge clk) disable iff (checks_off) drain_soon |-> !drain_busy_q)
  else $error("tbx_pulse: drain announced before t_r of the drain before it");

  a_measure_with_pair :
  assert property (@(posedge clk) disable iff (checks_off)
    pulse_in.valid == mark_q[STAGE_MEASURE].valid)
  else $error("tbx_pulse: measurement away from stage %0d of its pair", STAGE_MEASURE);

  a_pulse_capture_on :
  assert property (@(posedge clk) disable iff (checks_off)
    (pulse_bits.low || pulse_bits.high) |-> pulse_bits.valid && window_q.on)
  else $error("tbx_pulse: pulse bit in a window with capture off");

  a_event_capture_on :
  assert property (@(posedge clk) disable iff (checks_off)
    (events.low_valid || events.high_valid || (events.triggers != '0))
        |-> events.valid && window_q.on)
  else $error("tbx_pulse: event or trigger in a window with capture off");

  a_events_contiguous :
  assert property (@(posedge clk) disable iff (checks_off)
    events.valid && !events.last |=> events.valid && !events.first)
  else $error("tbx_pulse: gap inside the event pairs");

  a_events_follow_drain :
  assert property (@(posedge clk) disable iff (checks_off)
    drain.valid |-> ##STAGE_EVENT events.valid)
  else $error("tbx_pulse: event pair lost on its way out");

  a_events_first :
  assert property (@(posedge clk) disable iff (checks_off)
    drain.valid && drain.first |-> ##STAGE_EVENT events.first)
  else $error("tbx_pulse: first event pair moved");

  a_events_last :
  assert property (@(posedge clk) disable iff (checks_off)
    drain.valid && drain.last |-> ##STAGE_EVENT events.last)
  else $error("tbx_pulse: last event pair moved");

  a_no_extra_events :
  assert property (@(posedge clk) disable iff (checks_off)
    !drain.valid |-> ##STAGE_EVENT !events.valid)
  else $error("tbx_pulse: event pair with no drained pair");

  a_region_done_requested :
  assert property (@(posedge clk) disable iff (checks_off) region_done |-> ctl.region_access)
  else $error("tbx_pulse: region access answered without a request");

  a_region_request_held :
  assert property (@(posedge clk) disable iff (checks_off)
    ctl.region_access && !region_done |=> ctl.region_access && $stable(
      ctl.region_write
  ) && $stable(
      ctl.region_tone
  ) && $stable(
      ctl.region_word
  ) && $stable(
      ctl.region_wdata
  ))
  else $error("tbx_pulse: region request dropped or changed before its answer");

  a_region_wait :
  assert property (@(posedge clk) disable iff (checks_off) region_wait_q <= 16'(REGION_WAIT_MAX))
  else $error("tbx_pulse: region access waits more than %0d cycles", REGION_WAIT_MAX);

  a_region_apart :
  assert property (@(posedge clk) disable iff (checks_off)
    region_start |-> !draining ##1 !draining ##1 !drain.valid)
  else $error("tbx_pulse: region access overlaps a drain");

  a_active_count :
  assert property (@(posedge clk) disable iff (checks_off) ACTIVE_BITS'(TONES) >= active_q)
  else $error("tbx_pulse: %0d tones counted ACTIVE", active_q);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    // An event ends a pulse: its record was a pulse record that did not trigger
    a_event_ends_pulse :
    assert property (@(posedge clk) disable iff (checks_off)
      mark_q[STAGE_EVENT].valid && ended_12[lane] |-> $past(
        pulse_10[lane], STAGE_EVENT - STAGE_PULSE
    ) && !trigger_12[lane] && (length_12[lane] >= PULSE_COUNT_BITS'(LENGTH_MIN)))
    else $error("tbx_pulse: event on lane %0d where no pulse ends", lane);

    a_truncated_at_length :
    assert property (@(posedge clk) disable iff (checks_off)
      mark_q[STAGE_EVENT].valid && truncated_12[lane]
          |-> ended_12[lane] && (length_12[lane] >= window_q.cfg.max_length))
    else $error("tbx_pulse: lane %0d truncated below the maximum length", lane);

    a_area_bound :
    assert property (@(posedge clk) disable iff (checks_off)
      mark_q[STAGE_EVENT].valid && ended_12[lane]
          |-> write_state[lane].area < AREA_BITS'(AREA_LIMIT))
    else $error("tbx_pulse: area of lane %0d reaches 2^29", lane);

    a_trigger_pulse :
    assert property (@(posedge clk) disable iff (checks_off)
      mark_q[STAGE_EVENT].valid && trigger_12[lane] |-> $past(
        pulse_10[lane], STAGE_EVENT - STAGE_PULSE
    ) && !ended_12[lane] && (write_state[lane].phase == PHASE_ACTIVE))
    else $error("tbx_pulse: trigger on lane %0d without a pulse record", lane);
  end

  // Events leave in tone order
  a_event_tones :
  assert property (@(posedge clk) disable iff (checks_off)
    events.valid |-> (events.low.tone == TONE_INDEX_BITS'({mark_q[STAGE_EVENT].pair, 1'b0}))
        && (events.high.tone == events.low.tone + 1'b1)
        && (events.first == (mark_q[STAGE_EVENT].pair == '0)))
  else $error("tbx_pulse: event pair out of tone order");

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_check
    a_state_one_user :
    assert property (@(posedge clk) disable iff (checks_off) $onehot0(
        {drain_read_here[bank], drain_write_here[bank], region_read_here[bank]}
    ))
    else $error("tbx_pulse: two users of state bank %0d in one cycle", bank);

    a_param_one_user :
    assert property (@(posedge clk) disable iff (checks_off) $onehot0(
        {drain_read_here[bank], region_read_here[bank], region_write_here[bank]}
    ))
    else $error("tbx_pulse: two users of parameter bank %0d in one cycle", bank);
  end
`endif

endmodule
