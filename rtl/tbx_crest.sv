// Crest meter

module tbx_crest
  import tbx_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter cfg_t CFG = CFG_PRODUCT
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic          clk,
    input  logic          rst_n,
    input  tick_t         tick,
    input  gen_ctl_t      gen_ctl,
    input  logic          csum_clip,
    input  crest_tap_t    tap,
    output crest_report_t report
);

  localparam int unsigned LANES = SAMPLES_PER_CYCLE;
  localparam int unsigned PARTS = 2 * LANES;
  localparam int unsigned WORD_BITS = 32;
  localparam int unsigned HALF_BITS = WORD_BITS / 2;
  localparam int unsigned POWER_TOP_BITS = CREST_POWER_BITS - WORD_BITS;
  localparam int unsigned OVER_BITS = $clog2(LANES + 1);

  // Squares as the synthesis bank forms its products, kept as high * 2^SQUARE_FRAC + low
  localparam int unsigned SQUARE_SPLIT = 8;
  localparam int unsigned SQUARE_FRAC = 14;
  localparam int unsigned SQUARE_HIGH_BITS = 21;
  localparam int unsigned SQUARE_LOW_BITS = SQUARE_FRAC + 2;
  localparam int unsigned CYCLE_POWER_BITS = 2 * SAMPLE_BITS - 1 + $clog2(PARTS);
  localparam int unsigned CYCLE_HIGH_BITS = CYCLE_POWER_BITS - SQUARE_FRAC;

  // Cycles from the registered tap to the accumulators
  localparam int unsigned ACC_STAGE = 6;
  localparam int unsigned SAMPLE_STAGE = 1;
  localparam int unsigned PEAK_TREE_STAGE = 4;
  localparam int unsigned PEAK_DELAY = ACC_STAGE - PEAK_TREE_STAGE;
  localparam int unsigned OVER_DELAY = ACC_STAGE - SAMPLE_STAGE;

  // Channel samples from a generator index to its DAC word, its accumulator cycle and its csum
  // clip, which follows the channel sum by one channel sample
  localparam int unsigned DAC_LEAD = LAT_TONE + LAT_CSUM + LAT_SYNTH;
  localparam int unsigned MARK_STAGES = DAC_LEAD + ACC_STAGE / 2;
  localparam int unsigned CLIP_STAGE = LAT_TONE + LAT_CSUM + 1;

  // A boundary start can be followed by a restart one index later, so two stamps can wait at once
  localparam int unsigned STAMP_DEPTH = 2;
  localparam int unsigned STAMP_COUNT_BITS = $clog2(STAMP_DEPTH + 1);

  // Cycles from a finish at the accumulators to the report
  localparam int unsigned REPORT_DELAY = 2 * (CREST_REPORT_LEAD - MARK_STAGES);

  typedef logic [CREST_PEAK_BITS-1:0] magnitude_t;
  typedef logic signed [SAMPLE_BITS-1:0] sample_t;

  typedef struct packed {
    logic start;
    logic finish;
    logic abort_win;
    logic clip;
  } mark_t;

  typedef struct packed {
    logic signed [SQUARE_HIGH_BITS-1:0] high;
    logic [SQUARE_LOW_BITS-1:0]         low;
  } square_sum_t;

  // The power sum in three pieces, each with the carry it still owes the piece above
  typedef struct packed {
    logic [POWER_TOP_BITS-1:0] top;
    logic                      mid_carry;
    logic [HALF_BITS-1:0]      mid;
    logic                      low_carry;
    logic [HALF_BITS-1:0]      low;
  } power_sum_t;

  typedef struct packed {
    logic [POWER_TOP_BITS-1:0] top;
    logic [HALF_BITS:0]        mid;
    logic [HALF_BITS-1:0]      low;
  } power_closed_t;

  typedef struct packed {
    logic [WORD_BITS-1:0]        time_lo;
    logic [CREST_PEAK_BITS-1:0]  peak;
    power_closed_t               power;
    logic [CREST_COUNT_BITS-1:0] dac_sats;
    logic [CREST_COUNT_BITS-1:0] csum_sats;
  } closed_t;

  crest_tap_t                         tap_q;
  sample_t                            part_value    [       PARTS];
  magnitude_t                         part_magnitude[       PARTS];
  logic        [       OVER_BITS-1:0] over_count;
  logic        [       OVER_BITS-1:0] over_delay    [  OVER_DELAY];
  magnitude_t                         peak_four     [     PARTS/2];
  magnitude_t                         peak_two      [     PARTS/4];
  magnitude_t                         peak_delay    [PEAK_DELAY+1];
  square_sum_t                        square_tree;
  square_sum_t                        square_sum;
  logic        [CYCLE_POWER_BITS-1:0] cycle_power;

  mark_t                              mark          [ MARK_STAGES];
  mark_t                              mark_now;
  logic                               begin_window;
  logic                               close_window;
  logic                               window_done;
  logic                               window_open;
  logic                               take;
  logic                               stamp_push;
  logic                               stamp_to_head;
  logic        [       WORD_BITS-1:0] stamp_queue   [ STAMP_DEPTH];
  logic        [STAMP_COUNT_BITS-1:0] stamp_count;
  logic        [       WORD_BITS-1:0] stamp_open;

  power_sum_t                         power;
  power_sum_t                         power_base;
  magnitude_t                         peak_run;
  logic        [CREST_COUNT_BITS-1:0] dac_sats_run;
  logic        [CREST_COUNT_BITS-1:0] csum_sats_run;

  closed_t                            closed;
  logic        [    REPORT_DELAY-1:0] done_delay;
  crest_report_t                      held;
  logic                               unused;

  function automatic logic [OVER_BITS-1:0] count_over(input crest_tap_t samples);
    logic [OVER_BITS-1:0] count;
    count = '0;
    for (int q = 0; q < LANES; q++) begin
      if (clips(wide_sample_t'(samples.y[q].re)) || clips(wide_sample_t'(samples.y[q].im))) begin
        count = count + 1'b1;
      end
    end
    return count;
  endfunction

  assign unused = ^{
          tick.count[TIME_BITS-1:WORD_BITS],
          tick.parity,
          tick.settled,
          gen_ctl.track_land,
          gen_ctl.run,
          gen_ctl.land,
          gen_ctl.marker.clip
      };

  // Take the tap into the DAC port's cycle
  always_ff @(posedge clk) begin
    tap_q <= tap;
  end

  // Saturate, take magnitudes and count samples outside 16 bits
  for (genvar q = 0; q < LANES; q++) begin : g_lane
    always_ff @(posedge clk) begin
      part_value[2*q] <= clamp(wide_sample_t'(tap_q.y[q].re));
      part_value[2*q+1] <= clamp(wide_sample_t'(tap_q.y[q].im));
      part_magnitude[2*q] <= magnitude_t'(tap_q.y[q].re[PRESAT_BITS-1] ? -tap_q.y[q].re :
                                          tap_q.y[q].re);
      part_magnitude[2*q+1] <= magnitude_t'(tap_q.y[q].im[PRESAT_BITS-1] ? -tap_q.y[q].im :
                                            tap_q.y[q].im);
    end
  end

  always_ff @(posedge clk) begin
    over_count <= count_over(tap_q);
  end

  // Find the largest magnitude of the cycle
  always_ff @(posedge clk) begin
    for (int i = 0; i < PARTS / 2; i++) begin
      peak_four[i] <= (part_magnitude[2*i] > part_magnitude[2*i+1]) ? part_magnitude[2*i] :
          part_magnitude[2*i+1];
    end
    for (int i = 0; i < PARTS / 4; i++) begin
      peak_two[i] <= (peak_four[2*i] > peak_four[2*i+1]) ? peak_four[2*i] : peak_four[2*i+1];
    end
    peak_delay[0] <= (peak_two[0] > peak_two[1]) ? peak_two[0] : peak_two[1];
    for (int i = 1; i <= PEAK_DELAY; i++) begin
      peak_delay[i] <= peak_delay[i-1];
    end
  end

  // Delay the over-range count to the accumulators
  always_ff @(posedge clk) begin
    over_delay[0] <= over_count;
    for (int i = 1; i < OVER_DELAY; i++) begin
      over_delay[i] <= over_delay[i-1];
    end
  end

  // Square the saturated words and add the eight squares
  tbx_split_tree #(
      .PRODUCTS (PARTS),
      .DATA_BITS(SAMPLE_BITS),
      .COEF_BITS(SAMPLE_BITS),
      .SPLIT    (SQUARE_SPLIT),
      .FRAC     (SQUARE_FRAC),
      .HIGH_BITS(SQUARE_HIGH_BITS)
  ) u_square_tree (
      .clk     (clk),
      .data    (part_value),
      .coef    (part_value),
      .sum_high(square_tree.high),
      .sum_low (square_tree.low)
  );

  always_ff @(posedge clk) begin
    square_sum <= square_tree;
  end

  // Move the carries of the low half into the high half
  always_ff @(posedge clk) begin
    cycle_power[SQUARE_FRAC-1:0] <= square_sum.low[SQUARE_FRAC-1:0];
    cycle_power[CYCLE_POWER_BITS-1:SQUARE_FRAC] <= CYCLE_HIGH_BITS'(
        square_sum.high + SQUARE_HIGH_BITS'(square_sum.low[SQUARE_LOW_BITS-1:SQUARE_FRAC]));
  end

  // Delay the markers and the csum clip to the accumulators, one stage per channel sample
  // A load drops every marker in flight, so no window that started before it is reported.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark <= '{default: '0};
    end else if (tick.load) begin
      mark <= '{default: '0};
    end else if (tick.cs_first) begin
      mark[0] <= '{
          start: gen_ctl.marker.start,
          finish: gen_ctl.marker.finish,
          abort_win: gen_ctl.marker.abort_win,
          clip: 1'b0
      };
      for (int i = 1; i < MARK_STAGES; i++) begin
        mark[i] <= mark[i-1];
      end
      mark[CLIP_STAGE].clip <= csum_clip;
    end
  end

  // Pick the markers of the first cycle of each index
  // They are taken from the last stage a cycle early and registered, so that no add of the
  // accumulators waits on the time base's phase.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_now <= '0;
    end else begin
      mark_now <= tick.cs_first ? '0 : mark[MARK_STAGES-1];
    end
  end

  // Open and close windows
  assign begin_window = mark_now.start;
  assign close_window = mark_now.finish || mark_now.abort_win;
  assign window_done = mark_now.finish && window_open;
  assign take = begin_window || (window_open && !close_window);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open <= 1'b0;
    end else if (tick.load) begin
      window_open <= 1'b0;
    end else begin
      window_open <= take;
    end
  end

  // Queue the stamp of each start until its window opens
  assign stamp_push = tick.cs_first && gen_ctl.win_start;
  assign stamp_to_head = stamp_count == '0 || (stamp_count == STAMP_COUNT_BITS'(1) && begin_window);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_count <= '0;
    end else if (tick.load) begin
      stamp_count <= '0;
    end else if (stamp_push && !begin_window) begin
      stamp_count <= stamp_count + 1'b1;
    end else if (!stamp_push && begin_window) begin
      stamp_count <= stamp_count - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (begin_window) begin
      stamp_open <= stamp_queue[0];
      stamp_queue[0] <= stamp_queue[1];
    end
    if (stamp_push && stamp_to_head) begin
      stamp_queue[0] <= tick.count[WORD_BITS-1:0];
    end else if (stamp_push) begin
      stamp_queue[1] <= tick.count[WORD_BITS-1:0];
    end
  end

  // Accumulate the window
  // Each piece of the power takes the carry of the piece below a cycle late, so that no add is
  // wider than 18 bits. The carries still owed are added when the window closes.
  assign power_base = begin_window ? '0 : power;

  always_ff @(posedge clk) begin
    if (take) begin
      {power.low_carry, power.low} <= (HALF_BITS + 1)'(power_base.low)
          + (HALF_BITS + 1)'(cycle_power[HALF_BITS-1:0]);
      {power.mid_carry, power.mid} <= (HALF_BITS + 1)'(power_base.mid)
          + (HALF_BITS + 1)'(cycle_power[WORD_BITS-1:HALF_BITS])
          + (HALF_BITS + 1)'(power_base.low_carry);
      power.top <= power_base.top + POWER_TOP_BITS'(cycle_power[CYCLE_POWER_BITS-1:WORD_BITS])
          + POWER_TOP_BITS'(power_base.mid_carry);
      peak_run <= (begin_window || peak_delay[PEAK_DELAY] > peak_run) ? peak_delay[PEAK_DELAY] :
          peak_run;
      dac_sats_run <= (begin_window ? '0 : dac_sats_run)
          + CREST_COUNT_BITS'(over_delay[OVER_DELAY-1]);
      csum_sats_run <= (begin_window ? '0 : csum_sats_run) + CREST_COUNT_BITS'(mark_now.clip);
    end
  end

  // Close a finished window
  always_ff @(posedge clk) begin
    if (window_done) begin
      closed.time_lo   <= stamp_open;
      closed.peak      <= peak_run;
      closed.power.low <= power.low;
      closed.power.mid <= (HALF_BITS + 1)'(power.mid) + (HALF_BITS + 1)'(power.low_carry);
      closed.power.top <= power.top + POWER_TOP_BITS'(power.mid_carry);
      closed.dac_sats  <= dac_sats_run;
      closed.csum_sats <= csum_sats_run;
    end
  end

  // Report it CREST_REPORT_LEAD channel samples after its finish
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_delay  <= '0;
      held        <= '0;
    end else if (tick.load) begin
      done_delay  <= '0;
      held.report <= 1'b0;
    end else begin
      done_delay  <= {done_delay[REPORT_DELAY-2:0], window_done};
      held.report <= done_delay[REPORT_DELAY-1];
      if (done_delay[REPORT_DELAY-1]) begin
        held.time_lo <= closed.time_lo;
        held.peak <= closed.peak;
        held.power <= {
          closed.power.top + POWER_TOP_BITS'(closed.power.mid[HALF_BITS]),
          closed.power.mid[HALF_BITS-1:0],
          closed.power.low
        };
        held.dac_sats <= closed.dac_sats;
        held.csum_sats <= closed.csum_sats;
      end
    end
  end

  assign report = held;

`ifndef SYNTHESIS
  logic checks_off;
  assign checks_off = !rst_n;

  if (REPORT_DELAY < 2 || CYCLE_POWER_BITS <= WORD_BITS || ACC_STAGE % 2 != 0) begin : g_shape_check
    $error("tbx_crest: the pipeline does not fit the report lead");
  end

  // Check the samples of the load cycle itself rather than disable on it, because simulators
  // differ in whether disable iff sees the values before or after the edge.
  a_stamp_room :
  assert property (@(posedge clk) disable iff (checks_off) (stamp_push && !tick.load) |->
      (stamp_count < STAMP_COUNT_BITS'(STAMP_DEPTH) || begin_window))
  else $error("tbx_crest: a third start before the first reached the accumulators");

  a_stamp_waiting :
  assert property (@(posedge clk) disable iff (checks_off) (begin_window && !tick.load) |->
      stamp_count != '0)
  else $error("tbx_crest: a window opened with no stamp");

  a_report_once :
  assert property (@(posedge clk) disable iff (checks_off) report.report |=> !report.report)
  else $error("tbx_crest: report held for more than one cycle");

  a_report_second_cycle :
  assert property (@(posedge clk) disable iff (checks_off) (report.report && !tick.load) |->
      !tick.cs_first)
  else $error("tbx_crest: report outside the second cycle of a channel sample");

  a_fields_held :
  assert property (@(posedge clk) disable iff (checks_off) !report.report |-> $stable(
      {held.time_lo, held.peak, held.power, held.dac_sats, held.csum_sats}
  ))
  else $error("tbx_crest: results changed without a report");

  a_report_known :
  assert property (@(posedge clk) disable iff (checks_off) report.report |-> !$isunknown(report))
  else $error("tbx_crest: unknown results at a report");

  a_no_finish_and_abort :
  assert property (@(posedge clk) disable iff (checks_off) !(mark_now.finish && mark_now.abort_win))
  else $error("tbx_crest: finish and abort at one index");
`endif

endmodule
