// Tracking loop proof harness

module tbx_track_formal
  import tbx_pkg::*;
#(
    parameter int unsigned TONES = 8
) (
    input logic           clk,
    input logic           rst_n,
    input logic           soon,
    input track_win_t     win,
    input acc_result_t    acc_high,
    input acc_result_t    acc_low,
    input logic           discard_go,
    input track_win_t     discard_win,
    input track_ctl_t     ctl,
    input pulse_bits_t    pulse_bits,
    input logic [$clog2(TONES)-1:0] watch
);

  localparam cfg_t CFG = '{
      tones: TONES,
      taps: CFG_SMALL.taps,
      delay_depth: CFG_SMALL.delay_depth,
      desc_depth: CFG_SMALL.desc_depth,
      event_max: CFG_SMALL.event_max
  };
  localparam int unsigned TONE_BITS = $clog2(TONES);
  localparam int unsigned PAIRS = TONES / 2;
  localparam int unsigned PAIR_BITS = TONE_BITS - 1;
  localparam int unsigned LEAD = 4;
  localparam int unsigned STAGE_WRITE = 16;
  localparam int unsigned STAGE_PULSE = STAGE_MEASURE + PULSE_LEAD;
  // Quiet time after a drain's last pair, past t_r and the T reads of a tracking pass
  localparam int unsigned QUIET = TRACK_LEAD + 1 + TONES + 4;
  localparam int unsigned QUIET_BITS = $clog2(QUIET + 1);
  localparam int unsigned LEAD_BITS = $clog2(TRACK_LEAD + 2);

  typedef logic signed [TRACK_OFFSET_BITS-1:0] offset_t;

  drain_pair_t    drain;
  logic           drain_soon;
  track_discard_t discard;
  track_pair_t    out;
  pulse_in_t      pulse_in;
  track_status_t  status;
  logic           started = 1'b0;

  tbx_track #(
      .CFG(CFG)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .drain     (drain),
      .drain_soon(drain_soon),
      .discard   (discard),
      .ctl       (ctl),
      .out       (out),
      .pulse_in  (pulse_in),
      .pulse_bits(pulse_bits),
      .status    (status)
  );

  // Reset once at the start
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  // Drive drains as the dump registers do
  // A drain is announced 4 cycles ahead and hands one pair a cycle. The next one comes only
  // after a quiet time that ends long before the real minimum of N channel samples.
  logic [        2:0] to_first;
  logic [PAIR_BITS:0] pairs_left;
  logic [PAIR_BITS-1:0] pair;
  logic [QUIET_BITS-1:0] quiet;
  logic               can_announce;

  assign can_announce = (to_first == '0) && (pairs_left == '0) && (quiet == '0);
  assign drain_soon = rst_n && soon && can_announce;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      to_first   <= '0;
      pairs_left <= '0;
      pair       <= '0;
      quiet      <= '0;
    end else begin
      if (drain_soon) begin
        to_first <= 3'(LEAD);
      end else if (to_first != '0) begin
        to_first <= to_first - 1'b1;
      end
      if (to_first == 3'd1) begin
        pairs_left <= (PAIR_BITS + 1)'(PAIRS);
        pair       <= '0;
      end else if (pairs_left != '0) begin
        pairs_left <= pairs_left - 1'b1;
        pair       <= pair + 1'b1;
      end
      if (pairs_left == (PAIR_BITS + 1)'(1)) begin
        quiet <= QUIET_BITS'(QUIET);
      end else if (quiet != '0) begin
        quiet <= quiet - 1'b1;
      end
    end
  end

  // Hold the window tags through the drain, as the dump registers do
  track_win_t win_q;

  always_ff @(posedge clk) begin
    if (to_first == 3'd1) win_q <= win;
  end

  always_comb begin
    drain       = '0;
    drain.valid = pairs_left != '0;
    drain.first = drain.valid && (pair == '0);
    drain.last  = drain.valid && (pair == PAIR_BITS'(PAIRS - 1));
    drain.win   = win_q;
    drain.high  = acc_high;
    drain.low   = acc_low;
  end

  // Discard windows only outside a drain and its busy span
  assign discard.valid = discard_go;
  assign discard.win   = discard_win;

  always_comb begin
    if (rst_n) begin
      assume (!discard_go || (!drain_soon && !dut.drain_busy_q && !drain.valid
          && to_first == '0));
    end
  end

  // Read for a tracking pass only in the T cycles after a request, as the staging pass does
  always_comb begin
    if (rst_n) begin
      assume (!ctl.pass_read || dut.pass_left_q != '0);
      assume (ctl.pass_tone < TONE_INDEX_BITS'(TONES));
      assume (!ctl.region_access || ctl.region_tone < TONE_INDEX_BITS'(TONES));
    end
  end

  // Give pulse bits only with a pair in stage 10, as capture does
  always_comb begin
    if (rst_n) assume (!pulse_bits.valid || dut.mark_q[STAGE_PULSE].valid);
  end

  // Keep the watched tone
  logic [TONE_BITS-1:0] watch_q;

  always_ff @(posedge clk) watch_q <= watch;

  always_comb begin
    if (started) assume (watch == watch_q);
  end

  // Follow the change in flight from its request to its landing or a clearing
  logic                        clears;
  logic                        lands;
  logic                        flight;
  logic [TRACK_COUNT_BITS-1:0] c_star;

  tbx_track_follower u_follow (
      .clk          (clk),
      .rst_n        (rst_n),
      .drain        (drain),
      .discard      (discard),
      .request      (status.request),
      .clears       (clears),
      .lands        (lands),
      .flight       (flight),
      .c_star       (c_star)
  );

  // Read the watched tone's state word from its bank
  localparam int unsigned SLOT_BITS = 2 * TRACK_OFFSET_BITS;
  localparam int unsigned WORD_BITS = SLOT_BITS + TRACK_ESTIMATE_BITS + 8;

  logic [PAIR_BITS-1:0]    watch_pair;
  logic [PAIR_BITS-2:0]    watch_addr;
  logic [2*WORD_BITS-1:0]  word;
  logic [SLOT_BITS-1:0]    watch_slot;
  offset_t                 applied;
  offset_t                 decided;

  assign watch_pair = watch[TONE_BITS-1:1];
  assign watch_addr = watch_pair[PAIR_BITS-1:1];
  assign word = watch_pair[0] ? dut.g_bank[1].u_state.g_flops.mem[watch_addr]
                              : dut.g_bank[0].u_state.g_flops.mem[watch_addr];
  assign watch_slot = dut.state_valid_q[watch_pair] ? word[watch[0]*WORD_BITS+:SLOT_BITS] : '0;
  assign applied = dut.select_q ? watch_slot[SLOT_BITS-1-:TRACK_OFFSET_BITS]
                                : watch_slot[TRACK_OFFSET_BITS-1:0];
  assign decided = dut.select_q ? watch_slot[TRACK_OFFSET_BITS-1:0]
                                : watch_slot[SLOT_BITS-1-:TRACK_OFFSET_BITS];

  // Keep the values of the cycle before
  logic    last_valid;
  logic    last_lands;
  logic    last_clears;
  offset_t last_applied;
  offset_t last_decided;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
    end else begin
      last_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    last_lands   <= lands;
    last_clears  <= clears;
    last_applied <= applied;
    last_decided <= decided;
  end

  // Follow the watched tone's applied offset through the estimator
  logic [SLOT_BITS-1:0] read_slot;
  logic [SLOT_BITS-1:0] state_slot;
  logic [STAGE_WRITE:4] pipe_follows;

  assign read_slot = dut.state_valid_2 ? dut.state_rdata[watch_pair[0]][watch[0]*WORD_BITS+:SLOT_BITS]
                                        : '0;
  assign state_slot = dut.state_3[watch[0]].slot;

  for (genvar stage = 4; stage <= STAGE_WRITE; stage++) begin : g_follow
    offset_t piped;
    if (stage == STAGE_WRITE) begin : g_last
      assign piped = watch[0] ? dut.applied_16[1] : dut.applied_16[0];
    end else begin : g_inner
      assign piped = watch[0] ? dut.g_lane[1].u_tone.applied_q[stage]
                              : dut.g_lane[0].u_tone.applied_q[stage];
    end
    assign pipe_follows[stage] = !(dut.mark_q[stage].valid && dut.mark_q[stage].pair == watch_pair)
        || piped == applied;
  end

  // Place each pair marker by the cycles since the drain's first pair
  localparam int unsigned SINCE_BITS = $clog2(PAIRS + QUIET + 1);

  logic                  active;
  logic [SINCE_BITS-1:0] since;
  logic [STAGE_WRITE:1]  marks_placed;

  assign active = drain.valid || quiet != '0;
  assign since = drain.valid ? SINCE_BITS'(pair) : SINCE_BITS'(PAIRS + QUIET) - SINCE_BITS'(quiet);

  for (genvar stage = 1; stage <= STAGE_WRITE; stage++) begin : g_placed
    logic due;
    assign due = active && since >= SINCE_BITS'(stage)
        && since - SINCE_BITS'(stage) < SINCE_BITS'(PAIRS);
    assign marks_placed[stage] = (dut.mark_q[stage].valid == due) && (!due
        || dut.mark_q[stage].pair == PAIR_BITS'(since - SINCE_BITS'(stage)));
  end

  // Note any pair marker in the pipeline
  logic marks;

  always_comb begin
    marks = 1'b0;
    for (int stage = 1; stage <= STAGE_WRITE; stage++) begin
      marks = marks || dut.mark_q[stage].valid;
    end
  end

  // Helpers for the induction
  always_comb begin
    if (rst_n) begin
      p_drain_busy : assert (!(to_first != '0 || drain.valid || marks) || dut.drain_busy_q);
      p_lead_quiet : assert (quiet > QUIET_BITS'(QUIET - TRACK_LEAD - 1)
          ? dut.lead_q == LEAD_BITS'(quiet - QUIET_BITS'(QUIET - TRACK_LEAD - 1)) : dut.lead_q == '0);
      p_lead_busy : assert (dut.lead_q == '0 || dut.drain_busy_q);
      p_quiet_range : assert (quiet <= QUIET_BITS'(QUIET) && pairs_left <= (PAIR_BITS + 1)'(PAIRS)
          && to_first <= 3'(LEAD));
      p_drain_order : assert ((to_first == '0 || pairs_left == '0)
          && (pairs_left == '0 || pairs_left == (PAIR_BITS + 1)'(PAIRS) - (PAIR_BITS + 1)'(pair)));
      p_drain_quiet : assert (!(to_first != '0 || drain.valid) || quiet == '0);
      p_marks_placed : assert (marks_placed == '1);
      p_read_follows : assert (!(dut.mark_q[2].valid && dut.mark_q[2].pair == watch_pair)
          || read_slot == watch_slot);
      p_state_follows : assert (!(dut.mark_q[3].valid && dut.mark_q[3].pair == watch_pair)
          || state_slot == watch_slot);
      p_pipe_follows : assert (pipe_follows == '1);
      p_window_count : assert (dut.window_q.count == u_follow.drained_count);
      p_decided_free : assert (!(dut.window_q.decided && ((drain.valid && !drain.first)
          || dut.lead_q != '0)) || !dut.lockout_q);
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      p_request_alone : assert (!status.request || (!flight && !ctl.hold));
      p_in_flight_status : assert (!status.in_flight || flight);
      p_lockout_in_flight : assert (dut.lockout_q == flight);
      p_lockout_count : assert (!flight || dut.landing_count_q == c_star);
      if (last_valid) begin
        p_applied_at_landing : assert (applied == last_applied
            || (last_clears && applied == '0) || (last_lands && applied == last_decided));
      end
    end
  end

endmodule
