// Held settings

module tbx_settings
  import tbx_pkg::*;
#(
    parameter type req_t = logic,
    parameter type rsp_t = logic
) (
    input  logic clk,
    input  logic rst_n,
    input  req_t req,
    output rsp_t rsp
);

  localparam logic [HEADROOM_BITS-1:0] HEADROOM_INIT = HEADROOM_BITS'(4);
  localparam fe_cfg_t FE_INIT = '{
      input_sel: INPUT_ADC,
      dc_enable: 1'b0,
      dc_freeze: 1'b0,
      dc_shift: 4'd0,
      iq_enable: 1'b0,
      iq_gain: 16'sd16384,
      iq_phase: 16'sd0
  };

  // The channel sum takes the headroom of generator index g in channel sample g + 8, and the
  // front end takes its settings for channel sample m in the first cycle of m.
  localparam int unsigned HEADROOM_STAGES = LAT_TONE + LAT_CSUM;
  localparam logic [DELAY_BITS-1:0] FE_LEAD = DELAY_BITS'(LAT_ANLY);

  // A restart four channel samples after a landing can land settings again before the
  // front end has taken the first ones, so two landings can be in flight.
  localparam int unsigned FE_SLOTS = 2;

  logic                        write;
  logic                        fe_write;
  logic                        held;
  logic                        pending;
  logic    [HEADROOM_BITS-1:0] headroom_written;
  fe_cfg_t                     fe_written;
  logic    [HEADROOM_BITS-1:0] headroom_next;
  fe_cfg_t                     fe_next;
  logic    [HEADROOM_BITS-1:0] headroom_now;
  logic                        track_written;
  logic                        track_next;
  logic                        track_now;
  capture_tag_t                capture_written;
  capture_tag_t                capture_next;
  capture_tag_t                capture_now;
  logic                        capture_take;
  excite_e                     excite_written;
  excite_e                     excite_next;
  excite_e                     excite_now;
  excite_e                     excite_sample;
  logic                        excite_held;
  logic    [HEADROOM_BITS-1:0] headroom_line    [HEADROOM_STAGES];
  fe_cfg_t                     fe_slot          [       FE_SLOTS];
  logic    [     FE_SLOTS-1:0] fe_armed;
  logic    [   DELAY_BITS-1:0] fe_left          [       FE_SLOTS];
  fe_cfg_t                     fe_apply;
  logic                        fe_take;

  // Merge this cycle's write
  assign write = req.write_headroom || req.write_control || req.write_gain || req.write_phase
      || req.write_track || req.write_capture || req.write_excite;
  assign held  = (req.state != SEQ_IDLE) || pending;

  // Let only a front-end write reload the front end while idle
  // Every setting is in force then, so any other write would load the same value. Keeping the
  // other pages' writes out takes their rejection logic off the front-end slots.
  assign fe_write = req.write_control || req.write_gain || req.write_phase;

  always_comb begin
    headroom_next = headroom_written;
    fe_next       = fe_written;
    if (req.write_headroom) begin
      headroom_next = req.headroom;
    end
    if (req.write_control) begin
      fe_next.input_sel = req.fields.input_sel;
      fe_next.dc_enable = req.fields.dc_enable;
      fe_next.dc_freeze = req.fields.dc_freeze;
      fe_next.dc_shift  = req.fields.dc_shift;
      fe_next.iq_enable = req.fields.iq_enable;
    end
    if (req.write_gain) begin
      fe_next.iq_gain = req.fields.iq_gain;
    end
    if (req.write_phase) begin
      fe_next.iq_phase = req.fields.iq_phase;
    end
  end

  assign track_next = req.write_track ? req.track : track_written;
  assign capture_next = req.write_capture ? req.capture : capture_written;
  assign excite_next = req.write_excite ? req.excite : excite_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      headroom_written <= HEADROOM_INIT;
      fe_written       <= FE_INIT;
      track_written    <= 1'b0;
      capture_written  <= '0;
      excite_written   <= EXCITE_SINE;
    end else begin
      headroom_written <= headroom_next;
      fe_written       <= fe_next;
      track_written    <= track_next && !req.track_clear;
      capture_written  <= capture_next;
      excite_written   <= excite_next;
    end
  end

  // Hold settings while windows run and land them at a window start
  // A write in the cycle of the landing pulse is the last one before the start, so it joins.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending      <= 1'b0;
      headroom_now <= HEADROOM_INIT;
    end else begin
      if (req.landed) begin
        pending <= 1'b0;
      end else if (write && held) begin
        pending <= 1'b1;
      end
      if (req.landed || (write && !held)) begin
        headroom_now <= headroom_next;
      end
    end
  end

  // Take the loop setting like the others, and drop it where the return to OFF lands
  // The return is a change, not a setting, so the setting stays on until its landing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_now <= 1'b0;
    end else if (req.track_clear) begin
      track_now <= 1'b0;
    end else if (req.landed || (write && !held)) begin
      track_now <= track_next;
    end
  end

  // Take the capture setting like the others
  // The sequencer tags a window in the cycle before its start, so it is given the setting that
  // is in force from the next cycle, including one landing in this cycle.
  assign capture_take = req.landed || (write && !held);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_now <= '0;
    end else if (capture_take) begin
      capture_now <= capture_next;
    end
  end

  // Take the excitation mode like the others
  // The lanes see it one channel sample at a time, so an idle write in the first cycle of a
  // channel sample reaches them only at the next one, as the index it applies from.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      excite_now    <= EXCITE_SINE;
      excite_sample <= EXCITE_SINE;
      excite_held   <= 1'b0;
    end else begin
      if (capture_take) begin
        excite_now <= excite_next;
      end
      if (!req.cs_first) begin
        excite_sample <= capture_take ? excite_next : excite_now;
      end
      if (req.landed) begin
        excite_held <= 1'b0;
      end else if (req.write_excite && held) begin
        excite_held <= 1'b1;
      end
    end
  end

  // Count each front-end landing down to channel sample s + D - 10
  // Every landing waits the same time, so the older slot always fires first. Landings come in
  // the second cycle of a channel sample and the count steps in the first, so they never meet.
  assign fe_take = fe_armed[0] && req.cs_first && fe_left[0] == DELAY_BITS'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_apply <= FE_INIT;
      fe_armed <= '0;
      for (int slot = 0; slot < FE_SLOTS; slot++) begin
        fe_slot[slot] <= FE_INIT;
        fe_left[slot] <= '0;
      end
    end else if (req.landed) begin
      if (fe_armed[0]) begin
        fe_slot[1]  <= fe_next;
        fe_left[1]  <= req.delay - FE_LEAD;
        fe_armed[1] <= 1'b1;
      end else begin
        fe_slot[0]  <= fe_next;
        fe_left[0]  <= req.delay - FE_LEAD;
        fe_armed[0] <= 1'b1;
      end
    end else if (fe_write && !held) begin
      fe_apply <= fe_next;
    end else if (fe_take) begin
      fe_apply    <= fe_slot[0];
      fe_slot[0]  <= fe_slot[1];
      fe_left[0]  <= fe_left[1] - 1'b1;
      fe_armed[0] <= fe_armed[1];
      fe_armed[1] <= 1'b0;
    end else if (req.cs_first) begin
      for (int slot = 0; slot < FE_SLOTS; slot++) begin
        if (fe_armed[slot]) begin
          fe_left[slot] <= fe_left[slot] - 1'b1;
        end
      end
    end
  end

  // Delay the headroom to the channel sum's index
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < HEADROOM_STAGES; stage++) begin
        headroom_line[stage] <= HEADROOM_INIT;
      end
    end else if (req.cs_first) begin
      headroom_line[0] <= headroom_now;
      for (int stage = 1; stage < HEADROOM_STAGES; stage++) begin
        headroom_line[stage] <= headroom_line[stage-1];
      end
    end
  end

  assign rsp.headroom_written = headroom_written;
  assign rsp.fe_written       = fe_written;
  assign rsp.track_written    = track_written;
  assign rsp.pending          = pending;
  assign rsp.headroom         = headroom_line[HEADROOM_STAGES-1];
  assign rsp.fe_cfg           = fe_apply;
  assign rsp.track            = track_now;
  assign rsp.capture_written  = capture_written;
  assign rsp.capture          = capture_take ? capture_next : capture_now;
  assign rsp.excite_written   = excite_written;
  assign rsp.excite_held      = excite_held;
  assign rsp.excite           = excite_sample;

`ifndef SYNTHESIS
  // Keep the reset off the sampled signals
  logic checks_off;
  assign checks_off = !rst_n;

  a_landed_pending :
  assert property (@(posedge clk) disable iff (checks_off) req.landed |-> pending)
  else $error("tbx_settings: settings landed with none pending");

  a_landed_at_second_cycle :
  assert property (@(posedge clk) disable iff (checks_off) req.landed |-> !req.cs_first)
  else $error("tbx_settings: landing pulse in the first cycle of a channel sample");

  a_slots_free :
  assert property (@(posedge clk) disable iff (checks_off) req.landed |-> !fe_armed[1])
  else $error("tbx_settings: a third front-end landing while two were in flight");

  a_idle_write_alone :
  assert property (@(posedge clk) disable iff (checks_off) (write && !held) |-> fe_armed == '0)
  else $error("tbx_settings: idle write while a landing was in flight");

  a_slots_in_order :
  assert property (@(posedge clk) disable iff (checks_off)
      fe_armed[1] |-> fe_armed[0] && fe_left[0] < fe_left[1])
  else $error("tbx_settings: front-end landings out of order");

  a_clear_alone :
  assert property (@(posedge clk) disable iff (checks_off)
      req.track_clear |-> !req.write_track && track_now)
  else $error("tbx_settings: return to OFF landed with the loop setting off or written");

  a_excite_held_pending :
  assert property (@(posedge clk) disable iff (checks_off) excite_held |-> pending)
  else $error("tbx_settings: excitation write held with no settings pending");

  a_excite_steady :
  assert property (@(posedge clk) disable iff (checks_off)
      !req.cs_first |-> $stable(excite_sample))
  else $error("tbx_settings: excitation mode changed inside a channel sample");

  a_idle_in_force :
  assert property (@(posedge clk) disable iff (checks_off)
      (!held && fe_armed == '0) |-> fe_apply == fe_written)
  else $error("tbx_settings: front end idle with a setting not in force");

  a_delay_legal :
  assert property (@(posedge clk) disable iff (checks_off) req.landed |-> req.delay > FE_LEAD)
  else $error("tbx_settings: reference delay too short for the front-end landing");
`endif

endmodule
