// Tracking change in flight

module tbx_track_follower
  import tbx_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  drain_pair_t                 drain,
    input  track_discard_t              discard,
    input  logic                        request,
    output logic                        clears,
    output logic                        lands,
    output logic                        flight,
    output logic [TRACK_COUNT_BITS-1:0] c_star
);

  logic [TRACK_COUNT_BITS-1:0] drained_count;
  logic                        taken;
  logic                        taken_clear;
  logic [TRACK_COUNT_BITS-1:0] taken_count;

  // Take the tag of a drain's first pair or of a discarded window
  assign taken = (drain.valid && drain.first) || discard.valid;
  assign taken_clear = drain.valid ? drain.win.tag.clear : discard.win.tag.clear;
  assign taken_count = drain.valid ? drain.win.tag.count : discard.win.tag.count;
  assign clears = taken && taken_clear;
  assign lands = taken && !taken_clear && flight && (taken_count == c_star);

  // Follow the change from its request to its landing or a clearing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight        <= 1'b0;
      c_star        <= '0;
      drained_count <= '0;
    end else begin
      if (drain.valid && drain.first) begin
        drained_count <= drain.win.tag.count;
      end
      if (clears || lands) begin
        flight <= 1'b0;
      end
      if (request) begin
        flight <= 1'b1;
        c_star <= drained_count + 1'b1;
      end
    end
  end

endmodule
