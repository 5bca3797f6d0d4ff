// Cover points

module tb_cover
  import tbx_pkg::*;
#(
  parameter int TONES = 64,
  parameter int BEATS = 3 + 3 * TONES / 4
) (
  input logic        clk,
  input logic        active,
  input logic        psel,
  input logic        penable,
  input logic        pwrite,
  input logic [15:0] paddr,
  input logic [31:0] prdata,
  input logic        pready,
  input logic        pslverr,
  input logic [3:0]  adc_ovr,
  input logic        axis_tvalid,
  input logic        axis_tready,
  input logic        axis_tlast,
  input logic        frame_strobe,
  input logic [7:0]  frame_bytes[16 * BEATS],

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
  input logic [1:0][TRACK_ESTIMATE_BITS-1:0] estimate,

  // Capture, read inside the DUT
  input frame_hdr_t              drain_hdr,
  input logic                    capture_write,
  input logic [$clog2(TONES)-2:0] capture_pair,
  input logic [1:0][1:0]         capture_phase,
  input event_status_t           event_status,
  input logic                    event_veto,
  input logic                    monitor_pulse
);

  localparam int unsigned BIN_SHIFT = 8;
  localparam int unsigned NEAREST_BITS = TRACK_ESTIMATE_BITS - BIN_SHIFT + 1;
  localparam int unsigned DISTANCE_BITS = NEAREST_BITS + 2;
  localparam int EVENT_LIMIT = tb_pkg::event_limit(TONES);
  localparam logic [15:0] CAPTURE_STATUS = 16'h0284;
  localparam logic [15:0] CAPTURE_DROPS = 16'h02BC;
  localparam logic [7:0] EVENT_FORMAT = 8'd2;

  logic [7:0]  frame_flags;
  logic        read_done;
  logic        event_frame;
  logic [15:0] event_count;
  logic [15:0] lost_count;
  logic [15:0] vetoed_count;
  logic        any_truncated;
  logic        any_flagged;
  logic        any_coincident;

  logic [1:0]  phase_held[TONES];
  logic        capture_clear;
  logic [3:0]  held_at_clear;
  logic [15:0] phase_steps;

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

  // Keep the phase each tone was last written with
  // A first-of-epoch drain puts every tone back in WARMUP before any write-back, as reset does.
  assign capture_clear = drain.valid && drain.first && drain_hdr.first;

  always_ff @(posedge clk) begin
    if (!active || capture_clear) begin
      for (int tone = 0; tone < TONES; tone++) phase_held[tone] <= PHASE_WARMUP;
    end else if (capture_write) begin
      phase_held[2 * capture_pair] <= capture_phase[0];
      phase_held[2 * capture_pair + 1] <= capture_phase[1];
    end
  end

  // Find the phases present at a clearing
  always_comb begin
    held_at_clear = '0;
    for (int tone = 0; tone < TONES; tone++) held_at_clear[phase_held[tone]] = 1'b1;
  end

  // Find the phase steps of the pair written back, bit 4 x old + new
  always_comb begin
    phase_steps = '0;
    if (capture_write) begin
      for (int lane = 0; lane < 2; lane++)
        phase_steps[4 * phase_held[2 * capture_pair + lane] + capture_phase[lane]] = 1'b1;
    end
  end

  // Take the received frame's header
  assign frame_flags = frame_bytes[20];
  assign event_frame = frame_strobe && frame_bytes[21] == EVENT_FORMAT;
  assign event_count = {frame_bytes[25], frame_bytes[24]};
  assign lost_count = {frame_bytes[27], frame_bytes[26]};
  assign vetoed_count = {frame_bytes[29], frame_bytes[28]};
  assign read_done = psel && penable && pready && !pwrite && !pslverr;

  // Gather the bits of the frame's events
  // Bits 12, 13 and 15 of an event's first word are bits 4, 5 and 7 of its second byte.
  always_comb begin
    any_truncated = 1'b0;
    any_flagged = 1'b0;
    any_coincident = 1'b0;
    for (int k = 0; k < EVENT_LIMIT; k++) begin
      if (k < int'(event_count)) begin
        any_truncated |= frame_bytes[32 + 16 * k + 1][4];
        any_flagged |= frame_bytes[32 + 16 * k + 1][5];
        any_coincident |= frame_bytes[32 + 16 * k + 1][7];
      end
    end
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

  // Capture output select
  // CAPTURE_STATUS shows capture on and the select of the windows now starting.
  c_select_windows: cover property (read_done && paddr == CAPTURE_STATUS && prdata[0] && prdata[5:4] == 2'd0);
  c_select_both: cover property (read_done && paddr == CAPTURE_STATUS && prdata[0] && prdata[5:4] == 2'd1);
  c_select_events: cover property (read_done && paddr == CAPTURE_STATUS && prdata[0] && prdata[5:4] == 2'd2);

  // Event frames
  c_events_none: cover property (event_frame && event_count == 16'd0);
  c_events_some: cover property (event_frame && event_count != 16'd0);
  c_events_lost: cover property (event_frame && lost_count != 16'd0);
  c_event_frame_dropped: cover property (read_done && paddr == CAPTURE_DROPS && prdata != 32'd0);

  // Event bits
  // A coincident event is sent only while the veto is off, and the vetoed count is zero then. A
  // retuned event needs 1,024 tones, so capture_across_landing_1024 requires one instead.
  c_event_truncated: cover property (event_frame && any_truncated);
  c_event_flagged: cover property (event_frame && any_flagged);
  c_event_coincident_sent: cover property (event_frame && any_coincident);
  c_event_vetoed: cover property (event_frame && vetoed_count != 16'd0);

  // Capture phases
  // A record leaves its tone in the phase it found it in, or moves it.
  c_warmup_stays: cover property (phase_steps[4 * PHASE_WARMUP + PHASE_WARMUP]);
  c_idle_stays: cover property (phase_steps[4 * PHASE_IDLE + PHASE_IDLE]);
  c_active_stays: cover property (phase_steps[4 * PHASE_ACTIVE + PHASE_ACTIVE]);
  c_holdoff_stays: cover property (phase_steps[4 * PHASE_HOLDOFF + PHASE_HOLDOFF]);

  // Phase changes
  c_warmup_to_idle: cover property (phase_steps[4 * PHASE_WARMUP + PHASE_IDLE]);
  c_idle_to_active: cover property (phase_steps[4 * PHASE_IDLE + PHASE_ACTIVE]);
  c_active_to_holdoff: cover property (phase_steps[4 * PHASE_ACTIVE + PHASE_HOLDOFF]);
  c_active_to_idle: cover property (phase_steps[4 * PHASE_ACTIVE + PHASE_IDLE]);
  c_active_to_warmup_truncated: cover property (phase_steps[4 * PHASE_ACTIVE + PHASE_WARMUP]);
  c_holdoff_to_idle: cover property (phase_steps[4 * PHASE_HOLDOFF + PHASE_IDLE]);

  // Capture clearing
  c_clear_idle: cover property (capture_clear && held_at_clear[PHASE_IDLE]);
  c_clear_active_aborted: cover property (capture_clear && held_at_clear[PHASE_ACTIVE]);
  c_clear_holdoff: cover property (capture_clear && held_at_clear[PHASE_HOLDOFF]);

  // Window output select
  c_window_windows: cover property (drain.valid && drain.first && drain_hdr.capture.on && drain_hdr.capture.output_sel == OUTPUT_WINDOWS);
  c_window_both: cover property (drain.valid && drain.first && drain_hdr.capture.on && drain_hdr.capture.output_sel == OUTPUT_BOTH);
  c_window_events: cover property (drain.valid && drain.first && drain_hdr.capture.on && drain_hdr.capture.output_sel == OUTPUT_EVENTS);

  // Event store
  // The veto is the one in force for the drain that marks the window.
  c_coincident_veto_off: cover property (event_status.coincident && !event_veto);
  c_coincident_veto_on: cover property (event_status.coincident && event_veto);
  c_event_max_lost: cover property (event_status.lost != 2'd0);
  c_bank_drop: cover property (event_status.drop);

  // Pulse records
  c_pulse_record_monitor: cover property (monitor_pulse);

endmodule
