// Cover points

module tb_cover
  import tbx_pkg::*;
(
  input logic       clk,
  input logic       active,
  input logic       psel,
  input logic       penable,
  input logic       pready,
  input logic       pslverr,
  input logic [3:0] adc_ovr,
  input logic       axis_tvalid,
  input logic       axis_tready,
  input logic       axis_tlast,
  input logic       frame_strobe,
  input logic [7:0] frame_flags,

  // Tracking loop, read inside the DUT
  input drain_pair_t    drain,
  input track_discard_t discard,
  input track_ctl_t     track_ctl,
  input track_status_t  track_status,
  input gen_ctl_t       gen_ctl,
  input logic           counter_load,
  input logic           start_first,
  input logic           start_settle,
  input logic           loop_on,
  input logic           track_landed,
  input logic [TRACK_COUNT_BITS-1:0] landing_count,
  input logic [TRACK_COUNT_BITS-1:0] planned_count,
  input logic           change_cancel,
  input logic           pass_busy,
  input logic           write_return,
  input logic           write_setting,
  input logic           setting_on,
  input logic           settings_pending,
  input logic           write_valid,
  input logic           write_decided,
  input logic [7:0]     max_step,
  input logic [1:0][TRACK_OFFSET_BITS-1:0]   applied,
  input logic [1:0][TRACK_OFFSET_BITS-1:0]   decided,
  input logic [1:0][TRACK_ESTIMATE_BITS-1:0] estimate
);

  localparam int unsigned BIN_SHIFT = 8;
  localparam int unsigned NEAREST_BITS = TRACK_ESTIMATE_BITS - BIN_SHIFT + 1;
  localparam int unsigned DISTANCE_BITS = NEAREST_BITS + 2;

  logic       clear_taken;
  logic       start_alone;
  logic       after_load;
  logic       moved;
  logic [1:0] step_limited;
  logic signed [DISTANCE_BITS-1:0] step_limit;

  // Note a clearing window as the loop takes it
  assign clear_taken = (drain.valid && drain.first && drain.win.tag.clear)
      || (discard.valid && discard.win.tag.clear);

  // Note a tracking landing since the last clearing window
  always_ff @(posedge clk) begin
    if (!active || clear_taken) moved <= 1'b0;
    else if (track_landed) moved <= 1'b1;
  end

  // Tell a start from idle or a PPS start from a restart
  // The first start after a counter load is the PPS start.
  assign start_alone = gen_ctl.marker.start && !gen_ctl.marker.finish && !gen_ctl.marker.abort_win;

  always_ff @(posedge clk) begin
    if (!active) after_load <= 1'b0;
    else if (counter_load) after_load <= 1'b1;
    else if (gen_ctl.win_start) after_load <= 1'b0;
  end

  // Find a move cut to the maximum step
  // A move was cut to M when the estimate's nearest bin, (f + 128) >>> 8, lies more than M bins
  // from p.
  assign step_limit = $signed(DISTANCE_BITS'(max_step));

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    logic signed [NEAREST_BITS-1:0]  nearest;
    logic signed [DISTANCE_BITS-1:0] distance;

    assign nearest = NEAREST_BITS'(($signed(estimate[lane]) + 21'sd128) >>> BIN_SHIFT);
    assign distance = DISTANCE_BITS'(nearest) - DISTANCE_BITS'($signed(applied[lane]));
    assign step_limited[lane] = (decided[lane] != applied[lane])
        && ((distance > step_limit) || (distance < -step_limit));
  end

  default clocking @(posedge clk); endclocking
  default disable iff (!active);

  // APB
  cover property (psel && penable && pready && pslverr);
  cover property (psel && penable && !pready);
  cover property (psel && penable && !pready ##1 psel && penable && pready);

  // Converter
  cover property (adc_ovr != 4'h0);
  cover property (adc_ovr[3]);

  // Stream
  cover property (axis_tvalid && !axis_tready);
  cover property (axis_tvalid && !axis_tready ##1 axis_tvalid && axis_tready && axis_tlast);
  cover property (axis_tvalid && !axis_tready [*100]);

  // Window flags
  cover property (frame_strobe && frame_flags[0]);
  cover property (frame_strobe && frame_flags[1]);
  cover property (frame_strobe && frame_flags[2]);
  cover property (frame_strobe && frame_flags == 8'h0);

  // Track modes
  c_mode_off: cover property (drain.valid && drain.first && !drain.win.tag.track);
  c_mode_run: cover property (drain.valid && drain.first && drain.win.tag.track && track_ctl.mode == TRACK_RUN);
  c_mode_hold: cover property (drain.valid && drain.first && drain.win.tag.track && track_ctl.mode == TRACK_HOLD);

  // Mode changes
  c_off_to_run: cover property (!loop_on ##1 loop_on && track_ctl.mode == TRACK_RUN);
  c_off_to_hold: cover property (!loop_on ##1 loop_on && track_ctl.mode == TRACK_HOLD);
  c_run_to_hold: cover property (loop_on && track_ctl.mode == TRACK_RUN ##1 loop_on && track_ctl.mode == TRACK_HOLD);
  c_hold_to_run: cover property (loop_on && track_ctl.mode == TRACK_HOLD ##1 loop_on && track_ctl.mode == TRACK_RUN);
  c_run_to_off: cover property (write_return && track_ctl.mode == TRACK_RUN);
  c_hold_to_off: cover property (write_return && track_ctl.mode == TRACK_HOLD);
  c_off_over_held_setting: cover property (write_setting && !setting_on && settings_pending);

  // Loop limits
  c_reacquire: cover property (track_status.reacquires != 2'd0);
  c_bound_hit: cover property (track_status.bound_hits != 2'd0);
  c_step_limited: cover property (write_valid && write_decided && step_limited != 2'b00);

  // Track cancels
  // A tracking landing can come at most three channel samples after the cancel, so eight cycles
  // without one show that the cancel cut it.
  c_cancel_at_request: cover property (track_ctl.cancel && track_status.request);
  c_cancel_pass_running: cover property (change_cancel && pass_busy);
  c_cancel_pass_done_landing_cut: cover property (change_cancel && !pass_busy && landing_count != planned_count ##1 !track_landed [*8]);
  c_cancel_pass_done_landing_kept: cover property (change_cancel && !pass_busy && landing_count != planned_count ##[1:8] track_landed);
  c_cancel_landed_not_taken: cover property (track_ctl.cancel && track_status.in_flight && landing_count == planned_count);

  // Lockout
  c_lockout_ends_on_discard: cover property (discard.valid && track_status.lockout && !discard.win.tag.clear && discard.win.tag.count == planned_count);

  // Track landings
  c_landing_idle_start: cover property (track_landed && start_alone && !after_load);
  c_landing_restart: cover property (track_landed && gen_ctl.marker.start && (gen_ctl.marker.abort_win || (gen_ctl.marker.finish && start_first && !start_settle)));
  c_landing_pps_start: cover property (track_landed && start_alone && after_load);

  // Clearing
  c_clear_after_landing: cover property (clear_taken && moved);
  c_clear_ends_lockout: cover property (clear_taken && track_status.lockout);

endmodule
