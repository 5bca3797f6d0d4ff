// Loop checks of the tracking-change protocol

module tbx_track_sva
  import tbx_pkg::*;
#(
    parameter int unsigned TONES = 64
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input drain_pair_t                            drain,
    input logic                                   drain_soon,
    input track_discard_t                         discard,
    input logic                                   request,
    input logic                                   in_flight,
    input logic                                   hold,
    input logic                                   lockout,
    input logic [TRACK_COUNT_BITS-1:0]            landing_count,
    input logic                                   select,
    input logic                                   write,
    input logic [$clog2(TONES)-2:0]               write_pair,
    input logic [2*(2*TRACK_OFFSET_BITS+TRACK_ESTIMATE_BITS+8)-1:0] write_state
);

  localparam int unsigned PAIRS = TONES / 2;
  localparam int unsigned SLOT_BITS = 2 * TRACK_OFFSET_BITS;
  localparam int unsigned WORD_BITS = SLOT_BITS + TRACK_ESTIMATE_BITS + 8;
  // Quiet time after a drain's last pair that the proof gives, past t_r and the reads of a pass
  localparam int unsigned QUIET = TRACK_LEAD + 1 + TONES + 4;

  typedef logic signed [TRACK_OFFSET_BITS-1:0] offset_t;

  logic                        clears;
  logic                        lands;
  logic                        flight;
  logic [TRACK_COUNT_BITS-1:0] c_star;
  offset_t                     applied      [TONES];
  offset_t                     decided      [TONES];
  offset_t                     written      [2];
  offset_t                     written_next [2];
  logic [15:0]                 since_last;

  // Follow the change in flight from its request to its landing or a clearing
  tbx_track_follower u_follow (
      .clk          (clk),
      .rst_n        (rst_n),
      .drain        (drain),
      .discard      (discard),
      .request      (request),
      .clears       (clears),
      .lands        (lands),
      .flight       (flight),
      .c_star       (c_star)
  );

  // Keep p_t and a_t of every tone, and check that each write-back keeps p_t
  for (genvar lane = 0; lane < 2; lane++) begin : g_written
    logic [SLOT_BITS-1:0] slot;
    assign slot = write_state[lane*WORD_BITS+:SLOT_BITS];
    assign written[lane] = select ? slot[SLOT_BITS-1-:TRACK_OFFSET_BITS]
                                  : slot[TRACK_OFFSET_BITS-1:0];
    assign written_next[lane] = select ? slot[TRACK_OFFSET_BITS-1:0]
                                       : slot[SLOT_BITS-1-:TRACK_OFFSET_BITS];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int tone = 0; tone < TONES; tone++) begin
        applied[tone] <= '0;
        decided[tone] <= '0;
      end
    end else begin
      if (clears) begin
        for (int tone = 0; tone < TONES; tone++) begin
          applied[tone] <= '0;
          decided[tone] <= '0;
        end
      end else if (lands) begin
        for (int tone = 0; tone < TONES; tone++) begin
          applied[tone] <= decided[tone];
        end
      end
      if (write) begin
        decided[2*write_pair]   <= written_next[0];
        decided[2*write_pair+1] <= written_next[1];
      end
    end
  end

  // Count the cycles since the last pair of a drain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_last <= '1;
    end else if (drain.valid && drain.last) begin
      since_last <= '0;
    end else if (since_last != '1) begin
      since_last <= since_last + 1'b1;
    end
  end

  a_request_alone :
  assert property (@(posedge clk) disable iff (!rst_n) request |-> !flight && !hold)
  else $error("tracking pass asked for while a change is in flight or pending");

  a_lockout_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) lockout == flight)
  else $error("lockout %0d differs from the change in flight", lockout);

  a_lockout_count :
  assert property (@(posedge clk) disable iff (!rst_n) flight |-> landing_count == c_star)
  else $error("landing count %0d differs from c* %0d", landing_count, c_star);

  a_in_flight_status :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight |-> flight)
  else $error("change shown in flight after its landing or clearing");

  a_applied_at_landing :
  assert property (@(posedge clk) disable iff (!rst_n)
      write |-> written[0] == applied[2*write_pair] && written[1] == applied[2*write_pair+1])
  else $error("applied offset of pair %0d changed away from a landing or a clearing", write_pair);

  // Drains as far apart as the proof assumes
  a_drains_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_soon |-> since_last >= 16'(QUIET))
  else $error("drain announced %0d cycles after the last one", since_last);

endmodule

bind tbx_track tbx_track_sva #(
    .TONES(CFG.tones)
) u_formal_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .drain        (drain),
    .drain_soon   (drain_soon),
    .discard      (discard),
    .request      (status.request),
    .in_flight    (status.in_flight),
    .hold         (ctl.hold),
    .lockout      (lockout_q),
    .landing_count(landing_count_q),
    .select       (select_q),
    .write        (mark_q[STAGE_WRITE].valid),
    .write_pair   (mark_q[STAGE_WRITE].pair),
    .write_state  (write_state)
);
