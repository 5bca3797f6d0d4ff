// Tone generator

module tbx_tone
  import tbx_pkg::*;
#(
    parameter cfg_t CFG = CFG_PRODUCT,
    parameter type lanes_t = lane_value_t[CFG.tones/2-1:0],
    parameter type refs_t = struct packed {
      ref_sign_t [CFG.tones-1:0] sign;
      sideband_t                 sideband;
    }
) (
    input  logic      clk,
    input  logic      rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the channel-sample phase of the time base and four bits of the marker are needed here.
    input  tick_t     tick,
    input  gen_ctl_t  gen_ctl,
    // verilator lint_on UNUSEDSIGNAL
    input  stage_wr_t stage_wr,
    input  tone_cfg_t tone_cfg,
    input  logic      csum_clip,
    input  logic      synth_clip,
    output lanes_t    lanes,
    output refs_t     refs
);

  localparam int unsigned TONES = CFG.tones;
  localparam int unsigned LANES = TONES / 2;
  localparam int unsigned GROUP_LANES = LANES / CHANNELS;
  localparam int unsigned LANE_CYCLES = 2 * LAT_TONE;
  // Stage k of the control pipeline holds the control of k + 1 cycles ago.
  localparam int unsigned LAND_LATE_TAP = LANE_CYCLES - 5;
  localparam int unsigned RUN_TAP = LANE_CYCLES - 4;
  localparam int unsigned MARKER_TAP = LANE_CYCLES - 1;
  localparam int unsigned CTL_STAGES = MARKER_TAP + 1;

  typedef struct packed {
    logic    first;
    logic    run;
    excite_e excite;
    logic    win_start;
    logic    land;
    logic    track_land;
    logic    abort_win;
    logic    start;
    logic    finish;
  } ctl_stage_t;

  ctl_stage_t                   ctl_pipe      [CTL_STAGES];
  logic       [WINDOW_BITS-1:0] n_pending_q;
  logic       [WINDOW_BITS-1:0] n_active;
  logic                         stage_valid_q;
  stage_wr_t                    stage_q;
  sideband_t                    sideband_q;
  refs_t                        ref_word;

  // Delay the generator control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < CTL_STAGES; stage++) ctl_pipe[stage] <= '0;
    end else begin
      ctl_pipe[0] <= '{
          first: tick.cs_first,
          run: gen_ctl.run,
          excite: tone_cfg.excite,
          win_start: gen_ctl.win_start,
          land: gen_ctl.land,
          track_land: gen_ctl.track_land,
          abort_win: gen_ctl.marker.abort_win,
          start: gen_ctl.marker.start,
          finish: gen_ctl.marker.finish
      };
      for (int stage = 1; stage < CTL_STAGES; stage++) ctl_pipe[stage] <= ctl_pipe[stage-1];
    end
  end

  // Take the new N at a landing
  // A tracking landing keeps N, because a commit that cancels it may already have set the
  // pending N while the landing is still on its way.
  always_ff @(posedge clk) begin
    n_pending_q <= tone_cfg.n_pending;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) n_active <= WINDOW_BITS'(N_RESET);
    else if (ctl_pipe[0].first && ctl_pipe[0].land && !ctl_pipe[0].track_land) begin
      n_active <= n_pending_q;
    end
  end

  // Register the staging bus
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_valid_q <= 1'b0;
    else stage_valid_q <= stage_wr.valid;
  end

  always_ff @(posedge clk) begin
    stage_q <= stage_wr;
  end

  // Fan out to the lanes, one group per channel
  // Every group passes every staging write on, because each lane compares the whole lane index.
  for (genvar group = 0; group < CHANNELS; group++) begin : g_group
    logic                        first_q;
    logic                        start_q;
    logic                        land_q;
    logic                        land_late_q;
    logic                        run_q;
    excite_e                     excite_q;
    logic                        stage_valid;
    logic      [WINDOW_BITS-1:0] n_q;
    stage_wr_t                   stage_data;
    stage_wr_t                   stage_bus;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        first_q     <= 1'b0;
        start_q     <= 1'b0;
        land_q      <= 1'b0;
        land_late_q <= 1'b0;
        run_q       <= 1'b0;
        excite_q    <= EXCITE_SINE;
        stage_valid <= 1'b0;
      end else begin
        first_q <= ctl_pipe[0].first;
        start_q <= ctl_pipe[0].win_start;
        land_q <= ctl_pipe[0].land;
        land_late_q <= ctl_pipe[LAND_LATE_TAP].land;
        run_q <= ctl_pipe[RUN_TAP].run;
        excite_q <= ctl_pipe[RUN_TAP].excite;
        stage_valid <= stage_valid_q;
      end
    end

    always_ff @(posedge clk) begin
      n_q        <= n_active;
      stage_data <= stage_q;
    end

    always_comb begin
      stage_bus       = stage_data;
      stage_bus.valid = stage_valid;
    end

    for (genvar slot = 0; slot < GROUP_LANES; slot++) begin : g_lane
      localparam int unsigned LANE = group * GROUP_LANES + slot;

      tbx_tone_lane #(
          .CFG  (CFG),
          .req_t(stage_wr_t),
          .rsp_t(lane_value_t),
          .LANE (LANE)
      ) u_lane (
          .clk      (clk),
          .rst_n    (rst_n),
          .tick     (tick),
          .first    (first_q),
          .win_start(start_q),
          .land     (land_q),
          .land_late(land_late_q),
          .run      (run_q),
          .excite   (excite_q),
          .n_active (n_q),
          .stage    (stage_bus),
          .value    (lanes[LANE]),
          .signs    (ref_word.sign[2*LANE+:2])
      );
    end
  end

  // Record the sideband of the index leaving the lanes
  // The clip levels of channel sample k belong to generator index k - LAT_TONE, whose signs are
  // written in this same channel sample.
  always_ff @(posedge clk) begin
    sideband_q <= '{
        clip: csum_clip || synth_clip,
        abort_win: ctl_pipe[MARKER_TAP].abort_win,
        start: ctl_pipe[MARKER_TAP].start,
        finish: ctl_pipe[MARKER_TAP].finish
    };
  end

  assign ref_word.sideband = sideband_q;

  // Delay the reference words
  tbx_refdelay #(
      .CFG  (CFG),
      .req_t(refs_t),
      .rsp_t(refs_t)
  ) u_refdelay (
      .clk     (clk),
      .rst_n   (rst_n),
      .cs_first(tick.cs_first),
      .delay   (tone_cfg.delay),
      .delay_wr(tone_cfg.delay_wr),
      .wdata   (ref_word),
      .refs    (refs)
  );

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the asynchronous reset on purpose to stay quiet during reset.
  if (GROUP_LANES * CHANNELS != LANES) begin : g_tones_check
    $error("tone count %0d must be a multiple of %0d", TONES, 2 * CHANNELS);
  end

  a_land_start :
  assert property (@(posedge clk) disable iff (!rst_n) gen_ctl.land |-> gen_ctl.win_start)
  else $error("land without win_start");

  a_ctl_held :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    tick.cs_first |=> (tick.cs_first || gen_ctl == $past(
      gen_ctl
  )))
  else $error("gen_ctl changed inside a channel sample");

  a_excite_held :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    tick.cs_first |=> (tick.cs_first || tone_cfg.excite == $past(
      tone_cfg.excite
  )))
  else $error("excitation mode changed inside a channel sample");

  if (TONES < MAX_TONES) begin : g_index_check
    a_stage_index :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      stage_wr.valid |-> stage_wr.tone < TONE_INDEX_BITS'(TONES))
    else $error("staging index %0d out of range", stage_wr.tone);
  end

  a_stage_known :
  assert property (@(posedge clk) disable iff (!rst_n) stage_wr.valid |-> !$isunknown(stage_wr))
  else $error("staging write with unknown fields");

  a_window :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    (tick.cs_first && gen_ctl.land) |-> tone_cfg.n_pending >= WINDOW_BITS'(N_MIN))
  else $error("landing N %0d below the minimum", tone_cfg.n_pending);

  a_lanes_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(lanes))
  else $error("lane values unknown");

  a_signs_known :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    (!tick.cs_first && ctl_pipe[MARKER_TAP].run) |-> !$isunknown(
      ref_word.sign
  ))
  else $error("reference signs unknown for a running index");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
