// Tone generator against its mutant, staging flag

module tbx_tone_stage_miter
  import tbx_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input tick_t     tick,
    input gen_ctl_t  gen_ctl,
    input stage_wr_t stage_wr,
    input tone_cfg_t tone_cfg,
    input logic      csum_clip,
    input logic      synth_clip
);

  localparam cfg_t CFG = CFG_SMALL;
  localparam int unsigned TONES = CFG.tones;
  localparam int unsigned LANES = TONES / 2;
  localparam int unsigned GROUP_LANES = LANES / CHANNELS;
  localparam int unsigned CTL_STAGES = 2 * LAT_TONE;

  typedef lane_value_t [LANES-1:0] lanes_t;

  typedef struct packed {
    ref_sign_t [TONES-1:0] sign;
    sideband_t             sideband;
  } refs_t;

  lanes_t     gold_lanes;
  lanes_t     gate_lanes;
  refs_t      gold_refs;
  refs_t      gate_refs;
  logic       started = 1'b0;
  logic [1:0] fresh;
  logic       all_fixed;
  logic       landing;

  tbx_tone #(
      .CFG    (CFG),
      .lanes_t(lanes_t),
      .refs_t (refs_t)
  ) gold (
      .clk       (clk),
      .rst_n     (rst_n),
      .tick      (tick),
      .gen_ctl   (gen_ctl),
      .stage_wr  (stage_wr),
      .tone_cfg  (tone_cfg),
      .csum_clip (csum_clip),
      .synth_clip(synth_clip),
      .lanes     (gold_lanes),
      .refs      (gold_refs)
  );

  tbx_tone_gate #(
      .CFG    (CFG),
      .lanes_t(lanes_t),
      .refs_t (refs_t)
  ) gate (
      .clk       (clk),
      .rst_n     (rst_n),
      .tick      (tick),
      .gen_ctl   (gen_ctl),
      .stage_wr  (stage_wr),
      .tone_cfg  (tone_cfg),
      .csum_clip (csum_clip),
      .synth_clip(synth_clip),
      .lanes     (gate_lanes),
      .refs      (gate_refs)
  );

  // Reset once at the start, then let reset come and go
  always_ff @(posedge clk) started <= 1'b1;

  // Count the cycles since the reset was released, up to 2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fresh <= '0;
    else if (fresh < 2'd2) fresh <= fresh + 1'b1;
  end

  // Compare the registers outside the groups
  // The reference delay line is left out. Both copies hold the same delay line, fed the same
  // inputs but the word written, so their references agree while the written words agree.
  logic top_same;
  logic [CTL_STAGES-1:0] pipe_same;

  for (genvar stage = 0; stage < CTL_STAGES; stage++) begin : g_pipe
    assign pipe_same[stage] = gold.ctl_pipe[stage] == gate.ctl_pipe[stage];
  end

  assign top_same = gold.n_pending_q == gate.n_pending_q
      && gold.n_active == gate.n_active
      && gold.stage_valid_q == gate.stage_valid_q
      && gold.stage_q == gate.stage_q
      && gold.sideband_q == gate.sideband_q
      && (&pipe_same);

  // Compare the groups and their lanes
  // The mutated flag may differ while fresh is 0 and then stages the word left on the bus. Each
  // staged tone may differ until the staging bus writes it, and no landing starts before every
  // tone has been written since reset, because a change lands only after its staging pass.
  logic [CHANNELS-1:0][GROUP_LANES-1:0][1:0] fixed;
  logic [CHANNELS-1:0] group_same;
  logic [CHANNELS-1:0] group_quiet;
  logic [CHANNELS-1:0][GROUP_LANES-1:0] lane_same;
  logic [CHANNELS-1:0][GROUP_LANES-1:0] lane_quiet;

  for (genvar group = 0; group < CHANNELS; group++) begin : g_group
    assign group_same[group] = gold.g_group[group].first_q == gate.g_group[group].first_q
        && gold.g_group[group].start_q == gate.g_group[group].start_q
        && gold.g_group[group].land_q == gate.g_group[group].land_q
        && gold.g_group[group].land_late_q == gate.g_group[group].land_late_q
        && gold.g_group[group].excite_q == gate.g_group[group].excite_q
        && gold.g_group[group].run_q == gate.g_group[group].run_q
        && (gold.g_group[group].stage_valid == gate.g_group[group].stage_valid || fresh == 2'd0)
        && gold.g_group[group].n_q == gate.g_group[group].n_q
        && gold.g_group[group].stage_data == gate.g_group[group].stage_data;

    assign group_quiet[group] = (fresh != 2'd0 || !gold.g_group[group].stage_valid)
        && (!gold.g_group[group].land_q || all_fixed);

    for (genvar slot = 0; slot < GROUP_LANES; slot++) begin : g_lane
`define LANE_SAME(name) \
    (gold.g_group[group].g_lane[slot].u_lane.name == gate.g_group[group].g_lane[slot].u_lane.name)
      assign lane_same[group][slot] = `LANE_SAME(first_q) && `LANE_SAME(start_q)
          && `LANE_SAME(land_q) && `LANE_SAME(land_late_q) && `LANE_SAME(excite_q)
          && `LANE_SAME(square_q[0]) && `LANE_SAME(square_q[1]) && `LANE_SAME(square_q[2])
          && `LANE_SAME(square_q[3]) && `LANE_SAME(square_q[4])
          && `LANE_SAME(run_q)
          && (`LANE_SAME(staged[0]) || !fixed[group][slot][0])
          && (`LANE_SAME(staged[1]) || !fixed[group][slot][1])
          && `LANE_SAME(active[0]) && `LANE_SAME(active[1])
          && `LANE_SAME(out_amp_q[0]) && `LANE_SAME(out_amp_q[1])
          && `LANE_SAME(out_enable_q[0]) && `LANE_SAME(out_enable_q[1])
          && `LANE_SAME(phase_q[0]) && `LANE_SAME(phase_q[1])
          && `LANE_SAME(remainder_q[0]) && `LANE_SAME(remainder_q[1])
          && `LANE_SAME(sum_q[0]) && `LANE_SAME(sum_q[1])
          && `LANE_SAME(carry_q[0]) && `LANE_SAME(carry_q[1])
          && `LANE_SAME(clear_q[0]) && `LANE_SAME(clear_q[1])
          && `LANE_SAME(theta_q) && `LANE_SAME(value)
          && `LANE_SAME(sign_even_q) && `LANE_SAME(signs)
          && `LANE_SAME(u_cordic.quadrant_q[0]) && `LANE_SAME(u_cordic.quadrant_q[1])
          && `LANE_SAME(u_cordic.quadrant_q[2]) && `LANE_SAME(u_cordic.quadrant_q[3])
          && `LANE_SAME(u_cordic.z_q[0]) && `LANE_SAME(u_cordic.z_q[1])
          && `LANE_SAME(u_cordic.z_q[2])
          && `LANE_SAME(u_cordic.x_q[0]) && `LANE_SAME(u_cordic.x_q[1])
          && `LANE_SAME(u_cordic.x_q[2])
          && `LANE_SAME(u_cordic.y_q[0]) && `LANE_SAME(u_cordic.y_q[1])
          && `LANE_SAME(u_cordic.y_q[2])
          && `LANE_SAME(u_cordic.iq);
`undef LANE_SAME

      assign lane_quiet[group][slot] = (fresh != 2'd0 || fixed[group][slot] == '0)
          && (!gold.g_group[group].g_lane[slot].u_lane.land_q || all_fixed);

      // Mark the tones that the staging bus has written since reset
      for (genvar tone = 0; tone < 2; tone++) begin : g_tone
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) fixed[group][slot][tone] <= 1'b0;
          else if (gold.g_group[group].g_lane[slot].u_lane.stage_hit
              && gold.g_group[group].stage_data.tone[0] == 1'(tone)) begin
            fixed[group][slot][tone] <= 1'b1;
          end
        end
      end
    end
  end

  assign all_fixed = &fixed;
  assign landing = gold.ctl_pipe[0].land;

  // Land only after every tone has been staged since reset
  always_comb begin
    if (started && rst_n) assume (!gen_ctl.land || all_fixed);
  end

  // Start both copies in reset from the same state, then hold the invariant in every cycle
  // The comparison is asserted in the first cycle too, so that induction can substitute it.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (top_same && (&group_same) && (&lane_same));
    end
    assert (top_same);
    assert (&group_same);
    assert (&lane_same);
    assert ((&group_quiet) && (&lane_quiet) && (!landing || all_fixed));
    if (rst_n) begin
      assert (gold_lanes == gate_lanes);
      assert (gold.ref_word == gate.ref_word);
    end
  end

endmodule
