// Window sequencer checks

module tbx_time_sva
  import tbx_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input seq_state_e state,
    input logic       start_allowed,
    input logic       armed
);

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

endmodule

bind tbx_time tbx_time_sva u_formal_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (req.start),
    .state        (rsp.state),
    .start_allowed(rsp.start_allowed),
    .armed        (pps_status.armed)
);
