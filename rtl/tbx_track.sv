// Resonance tracking loop

module tbx_track
  import tbx_pkg::*;
#(
    parameter cfg_t CFG = CFG_PRODUCT
) (
    input  logic           clk,
    input  logic           rst_n,
    input  drain_pair_t    drain,
    input  logic           drain_soon,
    // Only the tags of a discarded window matter.
    /* verilator lint_off UNUSEDSIGNAL */
    input  track_discard_t discard,
    /* verilator lint_on UNUSEDSIGNAL */
    // The reduced build leaves the upper tone index bits unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input  track_ctl_t     ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    output track_pair_t    out,
    output pulse_in_t      pulse_in,
    input  pulse_bits_t    pulse_bits,
    output track_status_t  status
);

  localparam int unsigned TONES = CFG.tones;
  localparam int unsigned TONE_BITS = $clog2(TONES);
  localparam int unsigned PAIRS = TONES / 2;
  localparam int unsigned PAIR_BITS = TONE_BITS - 1;
  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_DEPTH = PAIRS / BANKS;
  localparam int unsigned BANK_ADDR_BITS = PAIR_BITS - 1;
  localparam int unsigned LANES = 2;
  localparam int unsigned OFFSET_BITS = TRACK_OFFSET_BITS;
  localparam int unsigned ESTIMATE_BITS = TRACK_ESTIMATE_BITS;
  localparam int unsigned RUN_BITS = 8;

  // Pipeline stages, a pair on the drain port in cycle c is in stage s in cycle c + s
  localparam int unsigned STAGE_READ = 1;
  localparam int unsigned STAGE_STATE = 3;
  localparam int unsigned STAGE_PULSE = STAGE_MEASURE + PULSE_LEAD;
  localparam int unsigned STAGE_OUT = LAT_TRACK;
  localparam int unsigned STAGE_RUN = 11;
  localparam int unsigned STAGE_BOUND = 13;
  localparam int unsigned STAGE_WRITE = 16;
  localparam int unsigned READ_TO_WRITE = STAGE_WRITE - STAGE_READ;

  // The request comes TRACK_LEAD + 1 cycles after the last pair
  localparam int unsigned LAST_TO_REQUEST = TRACK_LEAD + 1;
  localparam int unsigned LEAD_BITS = $clog2(LAST_TO_REQUEST + 1);
  localparam int unsigned PASS_BITS = $clog2(TONES + 1);

  // Words of the per-tone region
  localparam logic [1:0] WORD_ETA = 2'd0;
  localparam logic [1:0] WORD_ENABLE = 2'd1;
  localparam logic [1:0] WORD_OFFSET = 2'd2;

  typedef logic signed [OFFSET_BITS-1:0] offset_t;
  typedef logic signed [ESTIMATE_BITS-1:0] estimate_t;

  // Loop state of one tone, p and a in two slots picked by the global select bit
  typedef struct packed {
    logic [RUN_BITS-1:0]         run;
    estimate_t                   estimate;
    logic [1:0][OFFSET_BITS-1:0] slot;
  } tone_state_t;

  typedef struct packed {
    logic                       enable;
    logic signed [ETA_BITS-1:0] eta_im;
    logic signed [ETA_BITS-1:0] eta_re;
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
    logic                        track;
    logic                        measured;
    logic                        decided;
    logic                        retune;
    logic                        clean;
    logic [TRACK_COUNT_BITS-1:0] count;
    track_cfg_t                  cfg;
  } window_t;

  typedef enum logic [1:0] {
    REGION_IDLE,
    REGION_CAPTURE,
    REGION_COMMIT
  } region_state_e;

  // Global loop state
  logic                                                  lockout_q;
  logic                                                  cancelled_q;
  logic                                                  select_q;
  logic          [TRACK_COUNT_BITS-1:0]                  landing_count_q;
  logic          [           PAIRS-1:0]                  state_valid_q;
  logic          [           PAIRS-1:0]                  param_valid_q;

  // Taking a window
  logic                                                  take_drain;
  logic                                                  taken;
  logic                                                  taken_clear;
  logic          [TRACK_COUNT_BITS-1:0]                  taken_count;
  logic                                                  lockout_kept;
  logic                                                  landing;
  logic                                                  measured;
  window_t                                               window_q;

  // Drain pipeline
  logic          [       PAIR_BITS-1:0]                  next_pair_q;
  logic          [       PAIR_BITS-1:0]                  entry_pair;
  mark_t                                                 mark_q            [1:STAGE_WRITE];
  acc_result_t   [           LANES-1:0]                  acc_q             [1:STAGE_STATE];
  logic                                                  state_valid_2;
  logic                                                  param_valid_2;
  pair_state_t                                           state_3;
  pair_param_t                                           param_3;
  offset_t                                               applied_3         [        LANES];
  offset_t                                               decided_3         [        LANES];
  logic                                                  retune_3          [        LANES];
  track_result_t [           LANES-1:0]                  record_q          [4:STAGE_OUT];
  logic          [           LANES-1:0]                  pulse_10;
  logic          [           LANES-1:0]                  pulse_q;
  logic signed   [    MEASURE_BITS-1:0]                  target_8          [        LANES];
  logic                                                  outlier_11        [        LANES];
  logic                                                  reacquire_11      [        LANES];
  logic                                                  bound_hit_13      [        LANES];
  logic                                                  taken_13          [        LANES];
  estimate_t                                             estimate_13       [        LANES];
  offset_t                                               applied_16        [        LANES];
  offset_t                                               decided_16        [        LANES];
  estimate_t                                             estimate_16       [        LANES];
  logic          [        RUN_BITS-1:0]                  run_16            [        LANES];
  pair_state_t                                           write_state;
  logic                                                  moves_16;
  logic                                                  any_move_q;

  // Request and busy span
  logic          [       LEAD_BITS-1:0]                  lead_q;
  logic                                                  at_request;
  logic                                                  request;
  logic                                                  drain_busy_q;
  logic          [       PASS_BITS-1:0]                  pass_left_q;
  logic                                                  busy;

  // Tracking pass reads
  logic          [       PAIR_BITS-1:0]                  pass_pair;
  logic                                                  pass_read_q;
  logic                                                  pass_lane_q;
  logic                                                  pass_bank_q;
  logic                                                  pass_valid_q;
  pair_state_t                                           pass_word;
  offset_t                                               pass_offset_q;

  // Region access
  region_state_e                                         region_state_q;
  logic                                                  region_done_q;
  logic          [       PAIR_BITS-1:0]                  region_pair;
  logic                                                  region_lane;
  logic                                                  region_start;
  logic                                                  region_commit;
  logic                                                  region_done;
  logic                                                  region_write;
  logic          [                 1:0]                  region_word_q;
  logic                                                  region_lane_q;
  logic                                                  region_valid_q;
  logic          [                 1:0][OFFSET_BITS-1:0] region_slot_q;
  estimate_t                                             region_estimate_q;
  logic          [                 1:0][OFFSET_BITS-1:0] region_slot;
  estimate_t                                             region_estimate;
  pair_state_t                                           region_read_word;
  pair_param_t                                           region_param_q;
  pair_param_t                                           region_merged;
  tone_param_t                                           region_tone_param;
  logic          [   APB_DATA_BITS-1:0]                  region_value;

  // State and parameter RAM banks
  logic          [           BANKS-1:0]                  drain_read_here;
  logic          [           BANKS-1:0]                  drain_write_here;
  logic          [           BANKS-1:0]                  pass_here;
  logic          [           BANKS-1:0]                  region_read_here;
  logic          [           BANKS-1:0]                  region_write_here;
  logic          [           BANKS-1:0]                  state_en;
  logic          [           BANKS-1:0]                  param_en;
  logic          [  BANK_ADDR_BITS-1:0]                  state_addr        [        BANKS];
  logic          [  BANK_ADDR_BITS-1:0]                  param_addr        [        BANKS];
  logic          [      STATE_BITS-1:0]                  state_rdata       [        BANKS];
  logic          [      PARAM_BITS-1:0]                  param_rdata       [        BANKS];

  // Offset a tone shows as decided, p after a cancel or while no change is in flight
  function automatic offset_t shown_decided(input logic [1:0][OFFSET_BITS-1:0] slot,
                                            input logic in_flight, input logic select);
    return in_flight ? offset_t'(slot[!select]) : offset_t'(slot[select]);
  endfunction

  // Take a window, from its first drained pair or from its discard
  assign take_drain = drain.valid && drain.first;
  assign taken = take_drain || discard.valid;
  assign taken_clear = take_drain ? drain.win.tag.clear : discard.win.tag.clear;
  assign taken_count = take_drain ? drain.win.tag.count : discard.win.tag.count;
  assign lockout_kept = lockout_q && !taken_clear;
  assign landing = lockout_kept && (taken_count == landing_count_q);
  assign measured = drain.win.tag.track && (ctl.mode == TRACK_RUN) && !ctl.hold;

  // Clear, land and lock out
  // A landing flips the select bit, so every tone's decided slot becomes its applied one at once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lockout_q       <= 1'b0;
      select_q        <= 1'b0;
      landing_count_q <= '0;
    end else begin
      if (taken) begin
        lockout_q <= lockout_kept && !landing;
        select_q  <= select_q ^ landing;
      end
      if (request) begin
        lockout_q       <= 1'b1;
        landing_count_q <= window_q.count + 1'b1;
      end
    end
  end

  // Note a cancel from the next cycle on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancelled_q <= 1'b0;
    end else if (ctl.cancel) begin
      cancelled_q <= 1'b1;
    end else if (request) begin
      cancelled_q <= 1'b0;
    end
  end

  // Mark written pairs valid, and clear them all for a clearing window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_valid_q <= '0;
    end else begin
      if (mark_q[STAGE_WRITE].valid) begin
        state_valid_q[mark_q[STAGE_WRITE].pair] <= 1'b1;
      end
      if (taken && taken_clear) begin
        state_valid_q <= '0;
      end
    end
  end

  // Fix the window's settings and roles at its first pair
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
    end else if (take_drain) begin
      window_q.track <= drain.win.tag.track;
      window_q.measured <= measured;
      window_q.decided <= measured && !(lockout_kept && !landing);
      window_q.retune   <= drain.win.tag.track && lockout_kept
          && (drain.win.tag.land || drain.win.after_land);
      window_q.clean <= drain.win.win_flags == '0;
      window_q.count <= drain.win.tag.count;
      window_q.cfg <= ctl.cfg;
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
      for (int stage = 1; stage <= STAGE_WRITE; stage++) begin
        mark_q[stage] <= '0;
      end
    end else begin
      mark_q[1] <= '{
          valid: drain.valid,
          first: drain.valid && drain.first,
          last: drain.valid && drain.last,
          pair: entry_pair
      };
      for (int stage = 2; stage <= STAGE_WRITE; stage++) begin
        mark_q[stage] <= mark_q[stage-1];
      end
    end
  end

  // Advance the accumulators to the output
  always_ff @(posedge clk) begin
    acc_q[1] <= {drain.high, drain.low};
    for (int stage = 2; stage <= STAGE_STATE; stage++) begin
      acc_q[stage] <= acc_q[stage-1];
    end
  end

  // Stage 1: read the pair's state and look up its valid bits
  always_ff @(posedge clk) begin
    state_valid_2 <= state_valid_q[mark_q[STAGE_READ].pair];
    param_valid_2 <= param_valid_q[mark_q[STAGE_READ].pair];
  end

  // Stage 2: register the state, zero where it is not valid
  always_ff @(posedge clk) begin
    state_3 <= state_valid_2 ? pair_state_t'(state_rdata[mark_q[2].pair[0]]) : '0;
    param_3 <= param_valid_2 ? pair_param_t'(param_rdata[mark_q[2].pair[0]]) : '0;
  end

  // Take the pulse bits of the pair in stage 10
  assign pulse_10 = pulse_bits.valid ? {pulse_bits.high, pulse_bits.low} : '0;

  // Stage 3 to 16: estimate and decide for both tones
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign applied_3[lane] = offset_t'(state_3[lane].slot[select_q]);
    assign decided_3[lane] = offset_t'(state_3[lane].slot[!select_q]);

    tbx_track_tone u_tone (
        .clk          (clk),
        .cfg          (window_q.cfg),
        .measured     (window_q.measured),
        .decided      (window_q.decided),
        .window_track (window_q.track),
        .retune_window(window_q.retune),
        .window_clean (window_q.clean),
        .acc_1        (acc_q[1][lane]),
        .applied_3    (applied_3[lane]),
        .decided_3    (decided_3[lane]),
        .estimate_3   (state_3[lane].estimate),
        .run_3        (state_3[lane].run),
        .eta_re_3     (param_3[lane].eta_re),
        .eta_im_3     (param_3[lane].eta_im),
        .enable_3     (param_3[lane].enable),
        .pulse_10     (pulse_10[lane]),
        .retune_3     (retune_3[lane]),
        .target_8     (target_8[lane]),
        .outlier_11   (outlier_11[lane]),
        .reacquire_11 (reacquire_11[lane]),
        .bound_hit_13 (bound_hit_13[lane]),
        .taken_13     (taken_13[lane]),
        .estimate_13  (estimate_13[lane]),
        .applied_16   (applied_16[lane]),
        .decided_16   (decided_16[lane]),
        .estimate_16  (estimate_16[lane]),
        .run_16       (run_16[lane])
    );

    // Stage 16: form the new state word
    assign write_state[lane].run = run_16[lane];
    assign write_state[lane].estimate = estimate_16[lane];
    assign write_state[lane].slot[0] = select_q ? decided_16[lane] : applied_16[lane];
    assign write_state[lane].slot[1] = select_q ? applied_16[lane] : decided_16[lane];
  end

  // Stage 3: send the record on with the offset in force and its retune bit
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      record_q[4][lane].acc    <= acc_q[STAGE_STATE][lane];
      record_q[4][lane].offset <= window_q.track ? RECORD_OFFSET_BITS'(applied_3[lane]) : '0;
      record_q[4][lane].retune <= retune_3[lane];
      record_q[4][lane].pulse  <= 1'b0;
    end
    for (int stage = 5; stage <= STAGE_OUT; stage++) begin
      record_q[stage] <= record_q[stage-1];
    end
    pulse_q <= pulse_10;
  end

  // Stage 8: hand 256 p + e and the retune bit of both tones to capture
  assign pulse_in = '{
          valid: mark_q[STAGE_MEASURE].valid,
          high: '{retune: record_q[STAGE_MEASURE][1].retune, meas: target_8[1]},
          low: '{retune: record_q[STAGE_MEASURE][0].retune, meas: target_8[0]}
      };

  // Stage 11: send the pair out with its pulse bits
  always_comb begin
    out = '{
        valid: mark_q[STAGE_OUT].valid,
        first: mark_q[STAGE_OUT].first,
        last: mark_q[STAGE_OUT].last,
        high: record_q[STAGE_OUT][1],
        low: record_q[STAGE_OUT][0]
    };
    out.high.pulse = pulse_q[1];
    out.low.pulse  = pulse_q[0];
  end

  // Note whether the window moves any tone
  assign moves_16 = window_q.decided
      && ((decided_16[0] != applied_16[0]) || (decided_16[1] != applied_16[1]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_move_q <= 1'b0;
    end else if (take_drain) begin
      any_move_q <= 1'b0;
    end else if (mark_q[STAGE_WRITE].valid && moves_16) begin
      any_move_q <= 1'b1;
    end
  end

  // Count to t_r from the last pair and ask for the pass there
  assign at_request = lead_q == LEAD_BITS'(1);
  assign request = at_request && window_q.decided && any_move_q && !ctl.hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_q <= '0;
    end else if (drain.valid && drain.last) begin
      lead_q <= LEAD_BITS'(LAST_TO_REQUEST);
    end else if (lead_q != '0) begin
      lead_q <= lead_q - 1'b1;
    end
  end

  // Keep the region busy from drain_soon to t_r, and through the pass that follows
  assign busy = drain_soon || drain_busy_q || (pass_left_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_busy_q <= 1'b0;
      pass_left_q  <= '0;
    end else begin
      if (drain_soon) begin
        drain_busy_q <= 1'b1;
      end else if (at_request) begin
        drain_busy_q <= 1'b0;
      end
      if (request) begin
        pass_left_q <= PASS_BITS'(TONES);
      end else if (pass_left_q != '0) begin
        pass_left_q <= pass_left_q - 1'b1;
      end
    end
  end

  // Answer the pass two cycles after its read
  assign pass_pair = ctl.pass_tone[TONE_BITS-1:1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_read_q <= 1'b0;
    end else begin
      pass_read_q <= ctl.pass_read;
    end
  end

  always_ff @(posedge clk) begin
    pass_lane_q  <= ctl.pass_tone[0];
    pass_bank_q  <= pass_pair[0];
    pass_valid_q <= state_valid_q[pass_pair];
  end

  assign pass_word = pair_state_t'(state_rdata[pass_bank_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_offset_q <= '0;
    end else if (pass_read_q) begin
      pass_offset_q <= pass_valid_q ?
          shown_decided(pass_word[pass_lane_q].slot, lockout_q && !cancelled_q, select_q) : '0;
    end
  end

  // Serve the per-tone region: read, capture, then commit
  // An access starts only outside the busy span and then always completes two cycles later.
  // Its commit therefore comes by cycle c_d - 3 at the latest, before the drain reads its first
  // pair, so a write applies to that drain and a read sees no window taken in between.
  assign region_pair = ctl.region_tone[TONE_BITS-1:1];
  assign region_lane = ctl.region_tone[0];
  assign region_start = (region_state_q == REGION_IDLE) && ctl.region_access && !busy
      && !region_done_q;
  assign region_commit = region_state_q == REGION_COMMIT;
  assign region_done = region_commit;
  assign region_write = region_commit && ctl.region_write
      && ((region_word_q == WORD_ETA) || (region_word_q == WORD_ENABLE));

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
      region_valid_q <= state_valid_q[region_pair] && !(taken && taken_clear);
      region_slot_q <= region_read_word[region_lane].slot;
      region_estimate_q <= region_read_word[region_lane].estimate;
      region_param_q <= param_valid_q[region_pair] ? pair_param_t'(param_rdata[region_pair[0]])
          : '0;
    end
  end

  // Merge the written field into the pair's parameters
  always_comb begin
    region_merged = region_param_q;
    if (region_word_q == WORD_ETA) begin
      region_merged[region_lane_q].eta_re = ctl.region_wdata[ETA_BITS-1:0];
      region_merged[region_lane_q].eta_im = ctl.region_wdata[2*ETA_BITS-1:ETA_BITS];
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

  // Read value with the loop state as it is in the commit cycle
  // The valid bit is taken in the capture cycle together with a clearing discard of that cycle,
  // which is the only way it can change before the commit.
  assign region_slot = region_valid_q ? region_slot_q : '0;
  assign region_estimate = region_valid_q ? region_estimate_q : '0;
  assign region_tone_param = region_param_q[region_lane_q];

  always_comb begin
    case (region_word_q)
      WORD_ETA: region_value = {region_tone_param.eta_im, region_tone_param.eta_re};
      WORD_ENABLE: region_value = APB_DATA_BITS'(region_tone_param.enable);
      WORD_OFFSET:
      region_value = {
        RECORD_OFFSET_BITS'(shown_decided(region_slot, lockout_q && !cancelled_q, select_q)),
        RECORD_OFFSET_BITS'(offset_t'(region_slot[select_q]))
      };
      default: region_value = APB_DATA_BITS'(region_estimate);
    endcase
  end

  // Share each bank between the drain, the pass and the region
  // The drain reads pair k from bank k mod 2 and writes it back 15 cycles later, so the
  // write-back always meets a read of the other bank. The pass and the region use the
  // banks only outside the drain.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign drain_read_here[bank] = mark_q[STAGE_READ].valid
        && (mark_q[STAGE_READ].pair[0] == 1'(bank));
    assign drain_write_here[bank] = mark_q[STAGE_WRITE].valid
        && (mark_q[STAGE_WRITE].pair[0] == 1'(bank));
    assign pass_here[bank] = ctl.pass_read && (pass_pair[0] == 1'(bank));
    assign region_read_here[bank] = region_start && (region_pair[0] == 1'(bank));
    assign region_write_here[bank] = region_write && (region_pair[0] == 1'(bank));

    assign state_en[bank] = drain_read_here[bank] || drain_write_here[bank] || pass_here[bank]
        || region_read_here[bank];
    assign param_en[bank] = drain_read_here[bank] || region_read_here[bank]
        || region_write_here[bank];

    always_comb begin
      if (drain_write_here[bank]) begin
        state_addr[bank] = mark_q[STAGE_WRITE].pair[PAIR_BITS-1:1];
      end else if (drain_read_here[bank]) begin
        state_addr[bank] = mark_q[STAGE_READ].pair[PAIR_BITS-1:1];
      end else if (pass_here[bank]) begin
        state_addr[bank] = pass_pair[PAIR_BITS-1:1];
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

  // Report to the register file
  always_comb begin
    status = '0;
    status.request = request;
    status.pass_offset = pass_offset_q;
    status.region_done = region_done;
    status.region_rdata = region_done ? region_value : '0;
    status.in_flight = lockout_q && !cancelled_q;
    status.lockout = lockout_q;
    status.outliers     = 2'(mark_q[STAGE_RUN].valid && outlier_11[0])
        + 2'(mark_q[STAGE_RUN].valid && outlier_11[1]);
    status.reacquires   = 2'(mark_q[STAGE_RUN].valid && reacquire_11[0])
        + 2'(mark_q[STAGE_RUN].valid && reacquire_11[1]);
    status.bound_hits   = 2'(mark_q[STAGE_BOUND].valid && bound_hit_13[0])
        + 2'(mark_q[STAGE_BOUND].valid && bound_hit_13[1]);
  end

  // Keep the write-back an odd number of cycles after the read
  if (READ_TO_WRITE % 2 != 1) begin : g_even_write_back
    $error("tbx_track: write-back latency %0d is not odd", READ_TO_WRITE);
  end

  // Send the pairs out in the cycle after their pulse bits
  if (STAGE_OUT != STAGE_PULSE + 1) begin : g_out_stage
    $error("tbx_track: pairs leave in stage %0d, their pulse bits come in stage %0d", STAGE_OUT,
           STAGE_PULSE);
  end

  // Finish the write-back of the last pair before t_r
  if (STAGE_WRITE >= LAST_TO_REQUEST) begin : g_late_write_back
    $error("tbx_track: write-back in stage %0d reaches the request %0d cycles after the last pair",
           STAGE_WRITE, LAST_TO_REQUEST);
  end

`ifndef SYNTHESIS
  // Gate the checks through a net of their own, so that lint sees rst_n as asynchronous only
  logic checks_off;
  assign checks_off = !rst_n;

  localparam int unsigned FIRST_TO_REQUEST = PAIRS + TRACK_LEAD;
  localparam int unsigned REGION_WAIT_MAX = 3 * TONES / 2 + 32;

  logic        draining;
  drain_pair_t drained_q     [1:STAGE_OUT];
  logic [15:0] since_first_q;
  logic [ 1:0] requests_q;
  logic [15:0] region_wait_q;

  // Note any pair in the pipeline
  always_comb begin
    draining = drain.valid;
    for (int stage = 1; stage <= STAGE_WRITE; stage++) begin
      draining = draining || mark_q[stage].valid;
    end
  end

  // Keep the drained pairs for the output check
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= STAGE_OUT; stage++) begin
        drained_q[stage] <= '0;
      end
    end else begin
      drained_q[1] <= drain;
      for (int stage = 2; stage <= STAGE_OUT; stage++) begin
        drained_q[stage] <= drained_q[stage-1];
      end
    end
  end

  // Count cycles and requests from each drain's first pair, and the wait of a region access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_first_q <= '1;
      requests_q    <= '0;
      region_wait_q <= '0;
    end else begin
      if (take_drain) begin
        since_first_q <= 16'd1;
        requests_q    <= '0;
      end else begin
        if (since_first_q != '1) begin
          since_first_q <= since_first_q + 1'b1;
        end
        if (request) begin
          requests_q <= requests_q + 1'b1;
        end
      end
      region_wait_q <= (ctl.region_access && !region_done) ? region_wait_q + 1'b1 : '0;
    end
  end

  a_drain_contiguous :
  assert property (@(posedge clk) disable iff (checks_off)
    drain.valid && !drain.last |=> drain.valid && !drain.first)
  else $error("tbx_track: gap inside a drain");

  a_drain_last_pair :
  assert property (@(posedge clk) disable iff (checks_off)
    drain.valid |-> (drain.last == (entry_pair == PAIR_BITS'(PAIRS - 1))))
  else $error("tbx_track: last marker away from pair %0d", PAIRS - 1);

  a_drain_announced :
  assert property (@(posedge clk) disable iff (checks_off) drain.valid && drain.first |-> $past(
      drain_soon, 4
  ))
  else $error("tbx_track: drain without drain_soon four cycles before");

  a_soon_followed :
  assert property (@(posedge clk) disable iff (checks_off)
    drain_soon |-> ##4 (drain.valid && drain.first))
  else $error("tbx_track: drain_soon without a drain four cycles later");

  a_discard_outside_drain :
  assert property (@(posedge clk) disable iff (checks_off)
    discard.valid |-> !drain_soon && !drain_busy_q && !drain.valid)
  else $error("tbx_track: window discarded during a drain");

  a_out_follows_drain :
  assert property (@(posedge clk) disable iff (checks_off)
    drained_q[STAGE_OUT].valid |-> out.valid && (out.first == drained_q[STAGE_OUT].first)
        && (out.last == drained_q[STAGE_OUT].last) && (out.low.acc == drained_q[STAGE_OUT].low)
        && (out.high.acc == drained_q[STAGE_OUT].high))
  else $error("tbx_track: pair changed or lost on its way out");

  a_no_extra_out :
  assert property (@(posedge clk) disable iff (checks_off) !drained_q[STAGE_OUT].valid |-> !out.valid)
  else $error("tbx_track: pair appeared on the way out");

  a_out_contiguous :
  assert property (@(posedge clk) disable iff (checks_off)
    out.valid && !out.last |=> out.valid && !out.first)
  else $error("tbx_track: gap inside the pairs sent out");

  a_pulse_bits_with_pair :
  assert property (@(posedge clk) disable iff (checks_off)
    pulse_bits.valid |-> mark_q[STAGE_PULSE].valid)
  else $error("tbx_track: pulse bits without a pair in stage %0d", STAGE_PULSE);

  a_out_pulse :
  assert property (@(posedge clk) disable iff (checks_off)
    out.valid |-> (out.low.pulse == $past(pulse_10[0])) && (out.high.pulse == $past(pulse_10[1])))
  else $error("tbx_track: pulse bit changed on its way out");

  a_out_loop_off :
  assert property (@(posedge clk) disable iff (checks_off)
    out.valid && !window_q.track |-> (out.low.offset == '0) && (out.high.offset == '0)
        && !out.low.retune && !out.high.retune)
  else $error("tbx_track: offset or retune bit with the loop off");

  a_request_at_t_r :
  assert property (@(posedge clk) disable iff (checks_off)
    request |-> since_first_q == 16'(FIRST_TO_REQUEST))
  else $error("tbx_track: request away from t_r");

  a_one_request :
  assert property (@(posedge clk) disable iff (checks_off) request |-> requests_q == '0)
  else $error("tbx_track: second request for one window");

  a_no_request_in_flight :
  assert property (@(posedge clk) disable iff (checks_off) request |-> !lockout_q)
  else $error("tbx_track: request while a tracking change is in flight");

  a_pass_outside_drain :
  assert property (@(posedge clk) disable iff (checks_off) ctl.pass_read |-> !draining)
  else $error("tbx_track: pass read while draining");

  a_pass_after_request :
  assert property (@(posedge clk) disable iff (checks_off) ctl.pass_read |-> pass_left_q != '0)
  else $error("tbx_track: pass read outside the T cycles after a request");

  a_region_done_requested :
  assert property (@(posedge clk) disable iff (checks_off) region_done |-> ctl.region_access)
  else $error("tbx_track: region access answered without a request");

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
  else $error("tbx_track: region request dropped or changed before its answer");

  a_region_wait :
  assert property (@(posedge clk) disable iff (checks_off) region_wait_q <= 16'(REGION_WAIT_MAX))
  else $error("tbx_track: region access waits more than %0d cycles", REGION_WAIT_MAX);

  a_region_write_apart :
  assert property (@(posedge clk) disable iff (checks_off)
    region_write |-> !draining ##1 !drain.valid [* 2])
  else $error("tbx_track: region write lands inside a drain");

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    a_pulse_unused :
    assert property (@(posedge clk) disable iff (checks_off)
      mark_q[STAGE_RUN].valid && pulse_q[lane]
          |-> !outlier_11[lane] && !reacquire_11[lane] ##(STAGE_BOUND - STAGE_RUN) !taken_13[lane])
    else $error("tbx_track: pulse record of lane %0d used by the loop", lane);

    a_decided_bound :
    assert property (@(posedge clk) disable iff (checks_off)
      mark_q[STAGE_WRITE].valid |-> (decided_16[lane] != offset_t'(-1024))
          && (applied_16[lane] != offset_t'(-1024)))
    else $error("tbx_track: offset -1024 for lane %0d", lane);

    // |a| stays within B, or within |p| when B was lowered
    logic [OFFSET_BITS:0] decided_size;
    logic [OFFSET_BITS:0] applied_size;
    assign decided_size = (OFFSET_BITS + 1)'(decided_16[lane] < 0 ? -decided_16[lane] : decided_16[lane]);
    assign applied_size = (OFFSET_BITS + 1)'(applied_16[lane] < 0 ? -applied_16[lane] : applied_16[lane]);

    a_decided_within_bound :
    assert property (@(posedge clk) disable iff (checks_off)
      mark_q[STAGE_WRITE].valid && window_q.decided
          |-> (decided_size <= (OFFSET_BITS + 1)'(window_q.cfg.bound))
          || (decided_size <= applied_size))
    else $error("tbx_track: decided offset of lane %0d beyond the bound", lane);

    a_estimate_within_bound :
    assert property (@(posedge clk) disable iff (checks_off)
      mark_q[STAGE_BOUND].valid && taken_13[lane]
          |-> (estimate_13[lane] <= $signed(
        {2'b00, window_q.cfg.bound, 8'b0}
    )) && (estimate_13[lane] >= -$signed(
        {2'b00, window_q.cfg.bound, 8'b0}
    )))
    else $error("tbx_track: estimate of lane %0d beyond 256 B", lane);
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_check
    a_state_one_user :
    assert property (@(posedge clk) disable iff (checks_off) $onehot0(
        {drain_read_here[bank], drain_write_here[bank], pass_here[bank], region_read_here[bank]}
    ))
    else $error("tbx_track: two users of state bank %0d in one cycle", bank);

    a_param_one_user :
    assert property (@(posedge clk) disable iff (checks_off) $onehot0(
        {drain_read_here[bank], region_read_here[bank], region_write_here[bank]}
    ))
    else $error("tbx_track: two users of parameter bank %0d in one cycle", bank);
  end
`endif

endmodule
