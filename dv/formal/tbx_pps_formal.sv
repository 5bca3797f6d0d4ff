// PPS qualifier proof harness

module tbx_pps_formal
  import tbx_pkg::*;
#(
    parameter int unsigned PERIOD = 24,
    parameter int unsigned TOLERANCE = 4,
    parameter int unsigned WIDTH = 2,
    parameter int unsigned LOAD_BITS = 12
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 pps,
    input logic                 enable,
    input logic [          7:0] miss_limit,
    input logic                 load,
    input logic [TIME_BITS-1:0] load_time
);

  localparam int unsigned HIGH_BITS = 17;
  localparam int unsigned SETTLE = 3;
  localparam int unsigned LOAD_STEPS = 3;

  pps_cfg_t                    cfg;
  pps_status_t                 status;
  logic                        accept;
  logic        [TIME_BITS-1:0] count;
  logic                        started = 1'b0;
  logic        [          1:0] settle = '0;
  logic        [         15:0] min_width;
  logic        [         31:0] period;
  logic        [         15:0] tolerance;

  // Fix the settings from reset, within a small period
  // They are constants rather than assumed values, so that the qualifier's threshold and load
  // arithmetic folds away and the proof stays well inside its time limit.
  assign min_width = 16'(WIDTH);
  assign period    = 32'(PERIOD);
  assign tolerance = 16'(TOLERANCE);

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (rst_n && settle != 2'(SETTLE)) settle <= settle + 1'b1;
  end

  always_comb begin
    cfg            = '0;
    cfg.enable     = enable;
    cfg.min_width  = min_width;
    cfg.period     = period;
    cfg.tolerance  = tolerance;
    cfg.miss_limit = miss_limit;
    cfg.load_time  = load_time;
    if (!started) assume (!rst_n);
    else assume (rst_n);
    assume (miss_limit <= 8'd3);
    assume (load_time[3:0] == '0 && load_time[TIME_BITS-1:LOAD_BITS] == '0);
    if (settle != 2'(SETTLE)) assume (!enable);
  end

  // Sample counter with loads at any time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count <= '0;
    else if (load) count <= load_time;
    else count <= count + TIME_BITS'(SAMPLES_PER_CYCLE);
  end

  tbx_pps #(
      .CFG(CFG_SMALL)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .pps   (pps),
      .cfg   (cfg),
      .count (count),
      .load  (load),
      .accept(accept),
      .status(status)
  );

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
  logic signed [TIME_BITS-1:0] window_half;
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
  logic                        was_accept;
  logic                        was_outside;
  logic                        was_runt;
  logic                        was_miss;
  logic                        was_reacquire;
  logic                        missed_once;

  assign width = (min_width == '0) ? HIGH_BITS'(1) : HIGH_BITS'(min_width);
  assign lead = (TIME_BITS - 2)'(width) + (TIME_BITS - 2)'(LOAD_STEPS);
  assign gap = signed'(expected - count);
  assign window_half = TIME_BITS'(tolerance);
  assign rise = enable && p && !p_before;
  assign in_window = (gap >= -window_half) && (gap <= window_half);
  assign window = rise ? in_window : began_inside;
  assign decided = enable && p && (rise ? (width == HIGH_BITS'(1))
      : measuring && (high + 1'b1 == width));
  assign model_accept = decided && (!locked || window);
  assign model_outside = decided && locked && !window;
  assign model_runt = enable && measuring && !p;
  assign claim = p && (rise || measuring) && window;
  assign model_miss = enable && locked && (gap < -window_half) && !claim;
  assign model_last = (miss_limit != '0) && (9'(misses) + 9'd1 >= 9'(miss_limit));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p             <= 1'b0;
      p_before      <= 1'b0;
      measuring     <= 1'b0;
      began_inside  <= 1'b0;
      high          <= '0;
      pulse_at      <= '0;
      locked        <= 1'b0;
      misses        <= '0;
      expected      <= '0;
      captured      <= '0;
      was_accept    <= 1'b0;
      was_outside   <= 1'b0;
      was_runt      <= 1'b0;
      was_miss      <= 1'b0;
      was_reacquire <= 1'b0;
      missed_once   <= 1'b0;
    end else begin
      p        <= pps;
      p_before <= p;
      if (rise) begin
        high         <= HIGH_BITS'(1);
        pulse_at     <= count;
        began_inside <= in_window;
      end else if (measuring) begin
        high <= high + 1'b1;
      end
      if (!enable || load) measuring <= 1'b0;
      else if (rise) measuring <= (width != HIGH_BITS'(1));
      else if (measuring) measuring <= p && !decided;
      // Place the start pulse on the new scale, W + LOAD_STEPS cycles before the loaded count
      if (load) expected <= load_time + TIME_BITS'(period) - {lead, 2'b00};
      else if (model_accept) expected <= (rise ? count : pulse_at) + TIME_BITS'(period);
      else if (model_miss) expected <= expected + TIME_BITS'(period);
      if (!enable) begin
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
      was_accept    <= model_accept;
      was_outside   <= model_outside;
      was_runt      <= model_runt;
      was_miss      <= model_miss;
      was_reacquire <= model_miss && model_last;
      if (model_miss && !model_last) missed_once <= 1'b1;
      else if (model_accept || !locked) missed_once <= 1'b0;
    end
  end

  // Helpers for the induction
  // The reference and the qualifier agree on every register, and while locked the distance is the
  // expected time less the count, close enough for the 34-bit compare to match the 64-bit one.
  always_comb begin
    if (rst_n) begin
      p_input_follows : assert (p == dut.pps_q && p_before == dut.pps_prev);
      p_measuring_follows : assert (measuring == dut.tracking);
      p_width_follows : assert (!measuring
          || (high != '0 && 32'(high) + 32'(dut.width_left) == 32'(width)));
      p_pulse_follows : assert (pulse_at == dut.pulse_time);
      p_pulse_count : assert (!measuring || count == pulse_at + TIME_BITS'({high, 2'b00}));
      p_lock_follows : assert (locked == dut.locked && misses == dut.misses);
      p_distance_follows : assert (!locked || 34'(expected - count) == dut.distance);
      p_gap_range : assert (!locked || (gap >= -64'sd256 && gap <= signed'(TIME_BITS'(period))));
      p_flags_follow : assert (!locked
          || (dut.upper_ok == (gap <= window_half) && dut.below == (gap < -window_half)));
      p_window_follows : assert (!(locked && measuring) || dut.window_held == began_inside);
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      p_no_lockout : assert (!(decided && locked && window) || accept);
      p_accept : assert (accept == model_accept);
      p_events :
      assert (status.qualified == was_accept && status.outside == was_outside
          && status.runt == was_runt && status.missing == was_miss
          && status.reacquire == was_reacquire);
      p_state : assert (status.locked == locked && status.capture == captured);
      c_after_miss : cover (missed_once && accept && !load);
      c_limit_passed : cover (model_miss && misses >= miss_limit && miss_limit != '0);
    end
  end

endmodule
