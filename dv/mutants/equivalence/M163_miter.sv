// Time base against its mutant, loop switch-on at a start from idle

module tbx_time_idle_on_miter
  import tbx_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input time_req_t req,
    input logic      pps,
    input pps_cfg_t  pps_cfg
);

  typedef struct packed {
    time_rsp_t   rsp;
    tick_t       tick;
    gen_ctl_t    gen_ctl;
    desc_push_t  desc_push;
    pps_status_t pps_status;
    time_flush_t flush;
  } outputs_t;

  outputs_t gold_out;
  outputs_t gate_out;
  logic     started = 1'b0;

  tbx_time #(
      .CFG  (CFG_SMALL),
      .req_t(time_req_t),
      .rsp_t(time_rsp_t)
  ) gold (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (req),
      .rsp       (gold_out.rsp),
      .tick      (gold_out.tick),
      .gen_ctl   (gold_out.gen_ctl),
      .desc_push (gold_out.desc_push),
      .pps       (pps),
      .pps_cfg   (pps_cfg),
      .pps_status(gold_out.pps_status),
      .flush     (gold_out.flush)
  );

  tbx_time_gate #(
      .CFG  (CFG_SMALL),
      .req_t(time_req_t),
      .rsp_t(time_rsp_t)
  ) gate (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (req),
      .rsp       (gate_out.rsp),
      .tick      (gate_out.tick),
      .gen_ctl   (gate_out.gen_ctl),
      .desc_push (gate_out.desc_push),
      .pps       (pps),
      .pps_cfg   (pps_cfg),
      .pps_status(gate_out.pps_status),
      .flush     (gate_out.flush)
  );

  // Reset once at the start, then let reset come and go
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Compare every output out of reset
  always_comb begin
    if (started && rst_n) assert (gold_out == gate_out);
  end

  // Hold every register of both copies equal but the switch-on flag of a start from idle, which may differ only while no window start is presented, so that the comparison is inductive
  // Every edge that presents a window start loads the flag with it.
  // The qualifier is left out, and the script drives the mutated copy's qualifier outputs from
  // those of the other copy. Its inputs are the pulse, the settings, the count and the load, so
  // both copies' qualifiers agree while the registers below agree.
  always_comb begin
    if (started) begin
      assert (gold.count_low == gate.count_low);
      assert (gold.count_high == gate.count_high);
      assert (gold.low_wraps == gate.low_wraps);
      assert (gold.cs_first == gate.cs_first);
      assert (gold.parity == gate.parity);
      assert (gold.sample_early == gate.sample_early);
      assert (gold.loaded == gate.loaded);
      assert (gold.settle_count == gate.settle_count);
      assert (gold.settled == gate.settled);
      assert (gold.start_held == gate.start_held);
      assert (gold.stop_held == gate.stop_held);
      assert (gold.ready_held == gate.ready_held);
      assert (gold.ready_seen == gate.ready_seen);
      assert (gold.settings_held == gate.settings_held);
      assert (gold.settings_seen == gate.settings_seen);
      assert (gold.cancel_held == gate.cancel_held);
      assert (gold.arm_track == gate.arm_track);
      assert (gold.arm_off == gate.arm_off);
      assert (gold.plan_open == gate.plan_open);
      assert (gold.plan_left == gate.plan_left);
      assert (gold.plan_n == gate.plan_n);
      assert (gold.plan_stop == gate.plan_stop);
      assert (gold.plan_defer == gate.plan_defer);
      assert (gold.plan_arm == gate.plan_arm);
      assert (gold.plan_settings == gate.plan_settings);
      assert (gold.stop_planned == gate.stop_planned);
      assert (gold.plan == gate.plan);
      assert (gold.plan_mid == gate.plan_mid);
      assert (gold.plan_last == gate.plan_last);
      assert (gold.present == gate.present);
      assert (gold.present_first == gate.present_first);
      assert (gold.epoch == gate.epoch);
      assert (gold.epoch_inc == gate.epoch_inc);
      assert (gold.n_active == gate.n_active);
      assert (gold.capture == gate.capture);
      assert (gold.landed == gate.landed);
      assert (gold.settings_landed == gate.settings_landed);
      assert (gold.win_start == gate.win_start);
      assert (gold.sweep_active == gate.sweep_active);
      assert (gold.present_clear == gate.present_clear);
      assert (gold.present_settle == gate.present_settle);
      assert (gold.present_off == gate.present_off);
      assert (gold.present_idle_on == gate.present_idle_on || !gold.present.win_start);
      assert (gold.track_on == gate.track_on);
      assert (gold.track_count == gate.track_count);
      assert (gold.track_landed == gate.track_landed);
      assert (gold.push == gate.push);
      assert (gold.state == gate.state);
      assert (gold.guard == gate.guard);
      assert (gold.stop_left == gate.stop_left);
      assert (gold.stop_counting == gate.stop_counting);
      assert (gold.start_allowed == gate.start_allowed);
      assert (gold.armed == gate.armed);
      assert (gold.take_q == gate.take_q);
      assert (gold.pps_wait == gate.pps_wait);
      assert (gold.pps_left == gate.pps_left);
      assert (gold.flush_left == gate.flush_left);
    end
  end

endmodule

// Pulse qualifier left out of the proof, with its outputs driven by the script
module tbx_pps
  import tbx_pkg::*;
#(
    parameter cfg_t CFG = CFG_PRODUCT,
    parameter type req_t = pps_cfg_t,
    parameter type rsp_t = pps_status_t,
    parameter int unsigned LOAD_STEPS = 3
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 pps,
    input  req_t                 cfg,
    input  logic [TIME_BITS-1:0] count,
    input  logic                 load,
    output logic                 accept,
    output rsp_t                 status
);
  logic free_accept;
  rsp_t free_status;

  assign accept = free_accept;
  assign status = free_status;
endmodule
