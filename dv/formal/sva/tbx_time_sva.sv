// Window sequencer checks

module tbx_time_sva
  import tbx_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input seq_state_e state,
    input logic       start_allowed,
    input logic       armed,
    input logic       cs_first,
    input logic       settings_ready,
    input logic       settings_held,
    input logic       plan_settings,
    input logic [2:0] settle_planned
);

  logic ready_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_before <= 1'b0;
    else ready_before <= settings_ready;
  end

  a_allowed_not_stopping :
  assert property (@(posedge clk) disable iff (!rst_n) start_allowed |-> state != SEQ_STOPPING)
  else $error("start allowed while stopping");

  a_start_not_stopping :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state != SEQ_STOPPING)
  else $error("start issued while stopping");

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) state != seq_state_e'(2'd3))
  else $error("sequencer in an illegal state");

  a_armed_blocks_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(armed && start_allowed))
  else $error("start allowed while a PPS start is armed");

  // Settings hand-off
  a_settings_planned_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settings_ready && !ready_before) |-> ##[1:2] (cs_first && (settings_held || plan_settings)))
  else $error("pending settings missed the plan step after their channel sample");

  a_settings_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready_before |-> settings_held || plan_settings || settle_planned != '0)
  else $error("settings pending with no landing gathered, planned or in flight");

endmodule

bind tbx_time tbx_time_sva u_formal_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (req.start),
    .state         (rsp.state),
    .start_allowed (rsp.start_allowed),
    .armed         (pps_status.armed),
    .cs_first      (cs_first),
    .settings_ready(req.settings_ready),
    .settings_held (settings_held),
    .plan_settings (plan_settings),
    .settle_planned({plan.settle, plan_mid.settle, plan_last.settle})
);
