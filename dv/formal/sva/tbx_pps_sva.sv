// PPS qualifier checks

module tbx_pps_sva
  import tbx_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 pps,
    input pps_cfg_t             cfg,
    input logic [TIME_BITS-1:0] count,
    input logic                 load,
    input logic                 accept,
    input pps_status_t          status
);

  localparam int unsigned HIGH_BITS = 17;
  localparam int unsigned LOAD_STEPS = 3;

  // Reference qualifier on absolute times
  logic                        p;
  logic                        p_before;
  logic                        measuring;
  logic                        began_inside;
  logic        [HIGH_BITS-1:0] high;
  logic        [TIME_BITS-1:0] pulse_at;
  logic                        locked;
  logic        [          7:0] misses;
  logic        [TIME_BITS-1:0] expected;
  logic        [TIME_BITS-1:0] captured;
  logic        [HIGH_BITS-1:0] width;
  logic        [TIME_BITS-3:0] lead;
  logic signed [TIME_BITS-1:0] gap;
  logic signed [TIME_BITS-1:0] tolerance;
  logic                        rise;
  logic                        in_window;
  logic                        window;
  logic                        decided;
  logic                        model_accept;
  logic                        model_outside;
  logic                        model_runt;
  logic                        model_miss;
  logic                        model_last;
  logic                        claim;

  assign width = (cfg.min_width == '0) ? HIGH_BITS'(1) : HIGH_BITS'(cfg.min_width);
  assign lead = (TIME_BITS - 2)'(width) + (TIME_BITS - 2)'(LOAD_STEPS);
  assign gap = signed'(expected - count);
  assign tolerance = TIME_BITS'(cfg.tolerance);
  assign rise = cfg.enable && p && !p_before;
  assign in_window = (gap >= -tolerance) && (gap <= tolerance);
  assign window = rise ? in_window : began_inside;
  assign decided = cfg.enable && p && (rise ? (width == HIGH_BITS'(1)) : measuring && (high + 1'b1 == width));
  assign model_accept = decided && (!locked || window);
  assign model_outside = decided && locked && !window;
  assign model_runt = cfg.enable && measuring && !p;
  assign claim = p && (rise || measuring) && window;
  assign model_miss = cfg.enable && locked && (gap < -tolerance) && !claim;
  assign model_last = (cfg.miss_limit != '0) && (9'(misses) + 9'd1 >= 9'(cfg.miss_limit));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p            <= 1'b0;
      p_before     <= 1'b0;
      measuring    <= 1'b0;
      began_inside <= 1'b0;
      high         <= '0;
      pulse_at     <= '0;
      locked       <= 1'b0;
      misses       <= '0;
      expected     <= '0;
      captured     <= '0;
    end else begin
      p        <= pps;
      p_before <= p;

      // Measure
      if (rise) begin
        high         <= HIGH_BITS'(1);
        pulse_at     <= count;
        began_inside <= in_window;
      end else if (measuring) begin
        high <= high + 1'b1;
      end
      if (!cfg.enable || load) measuring <= 1'b0;
      else if (rise) measuring <= (width != HIGH_BITS'(1));
      else if (measuring) measuring <= p && !decided;

      // Expected time, after a load one period after the start pulse on the new scale
      if (load) expected <= cfg.load_time + TIME_BITS'(cfg.period) - {lead, 2'b00};
      else if (model_accept) expected <= (rise ? count : pulse_at) + TIME_BITS'(cfg.period);
      else if (model_miss) expected <= expected + TIME_BITS'(cfg.period);

      // Lock
      if (!cfg.enable) begin
        locked <= 1'b0;
        misses <= '0;
      end else if (model_accept) begin
        locked <= 1'b1;
        misses <= '0;
      end else if (model_miss) begin
        if (model_last) begin
          locked <= 1'b0;
          misses <= '0;
        end else if (misses != '1) begin
          misses <= misses + 1'b1;
        end
      end
      if (model_accept) captured <= rise ? count : pulse_at;
    end
  end

  // Take every pulse of valid width that began inside the window
  a_no_lockout :
  assert property (@(posedge clk) disable iff (!rst_n) (decided && locked && window) |-> accept)
  else $error("PPS pulse inside the window did not qualify");

  a_accept :
  assert property (@(posedge clk) disable iff (!rst_n) accept == model_accept)
  else $error("PPS qualification differs from the reference");

  a_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> (status.qualified == $past(model_accept)) && (status.outside == $past(model_outside))
      && (status.runt == $past(model_runt)) && (status.missing == $past(model_miss))
      && (status.reacquire == $past(model_miss && model_last)))
  else $error("PPS events differ from the reference");

  a_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      (status.locked == locked) && (status.capture == captured))
  else $error("PPS lock or capture differs from the reference");

endmodule

bind tbx_pps tbx_pps_sva u_formal_sva (
    .clk   (clk),
    .rst_n (rst_n),
    .pps   (pps),
    .cfg   (cfg),
    .count (count),
    .load  (load),
    .accept(accept),
    .status(status)
);
