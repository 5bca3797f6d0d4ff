// Staging words, cancels and pass age

module tbx_change_follower
  import tbx_pkg::*;
#(
    parameter int unsigned TONES = 64
) (
    input  logic clk,
    input  logic rst_n,
    input  logic stage_start,
    input  logic stage_track,
    input  logic stage_read,
    input  logic cancel,
    input  logic change_cancel,
    input  logic landed,
    input  logic track_start,
    output logic word_read,
    output logic track_word_read,
    output logic after_cancel,
    output logic cut,
    output logic overdue
);

  // A word passes the read, the entry register, 23 divider stages and the output register
  localparam int unsigned WORD_LATENCY = PHASE_BITS + 10;
  localparam int unsigned PASS_LIMIT = TONES + 41;
  localparam int unsigned AGE_BITS = $clog2(PASS_LIMIT + 2);

  logic                    pass_kind;
  logic [WORD_LATENCY-1:0] read_any;
  logic [WORD_LATENCY-1:0] read_track;
  logic [AGE_BITS-1:0]     age;

  assign word_read = read_any[WORD_LATENCY-1];
  assign track_word_read = read_track[WORD_LATENCY-1];
  assign overdue = age >= AGE_BITS'(PASS_LIMIT);

  // Follow each staging word from its read, and each tracking pass from its start
  // The age stops at its top value, which is past the limit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_kind    <= 1'b0;
      read_any     <= '0;
      read_track   <= '0;
      after_cancel <= 1'b0;
      cut          <= 1'b0;
      age          <= '0;
    end else begin
      if (stage_start) begin
        pass_kind <= stage_track;
      end
      read_any   <= {read_any[WORD_LATENCY-2:0], stage_read};
      read_track <= {read_track[WORD_LATENCY-2:0], stage_read && pass_kind};
      if (cancel) begin
        after_cancel <= 1'b1;
      end else if (stage_start && stage_track) begin
        after_cancel <= 1'b0;
      end
      if (change_cancel) begin
        cut <= 1'b1;
      end else if (landed) begin
        cut <= 1'b0;
      end
      if (track_start) begin
        age <= AGE_BITS'(1);
      end else if (age != '0 && age != '1) begin
        age <= age + 1'b1;
      end
    end
  end

endmodule
