// Change control checks of the tracking-change protocol

module tbx_change_sva
  import tbx_pkg::*;
#(
    parameter int unsigned TONES = 64
) (
    input logic clk,
    input logic rst_n,
    input logic pending,
    input logic track_pending,
    input logic off_pending,
    input logic cancel,
    input logic track_start,
    input logic stage_start,
    input logic stage_track,
    input logic stage_read,
    input logic stage_busy,
    input logic stage_ready,
    input logic stage_write,
    input logic change_ready,
    input logic change_track,
    input logic change_off,
    input logic change_cancel,
    input logic landed,
    input logic track_on,
    input logic request
);

  logic word_read;
  logic track_word_read;
  logic after_cancel;
  logic cut;
  logic overdue;

  // Follow each staging word from its read, and each tracking pass from its start
  tbx_change_follower #(
      .TONES(TONES)
  ) u_follow (
      .clk            (clk),
      .rst_n          (rst_n),
      .stage_start    (stage_start),
      .stage_track    (stage_track),
      .stage_read     (stage_read),
      .cancel         (cancel),
      .change_cancel  (change_cancel),
      .landed         (landed),
      .track_start    (track_start),
      .word_read      (word_read),
      .track_word_read(track_word_read),
      .after_cancel   (after_cancel),
      .cut            (cut),
      .overdue        (overdue)
  );

  // One change in flight
  a_one_change :
  assert property (@(posedge clk) disable iff (!rst_n) !(pending && track_pending))
  else $error("tracking change in flight beside a host change");

  a_pass_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_start |-> !track_pending && !stage_busy && !stage_ready)
  else $error("tracking pass started over a change or a pass");

  a_no_pass_over_host :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_start && stage_track |-> !pending && !cancel && !track_pending)
  else $error("tracking pass started while a change is pending or cancelled");

  // No tracking word after a commit or a return to OFF
  a_word_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) stage_write |-> word_read)
  else $error("staging word left away from its read latency");

  a_no_track_word_after_cancel :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_write && track_word_read |-> !after_cancel)
  else $error("tracking word left the staging pass after a commit or a return to OFF");

  // Tracking pass time
  a_pass_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_pending && overdue |-> stage_ready)
  else $error("tracking pass not complete within its time limit");

  // Hand-over to the sequencer
  a_cancel_with_track :
  assert property (@(posedge clk) disable iff (!rst_n) change_cancel |-> change_track)
  else $error("cancel sent without a tracking change");

  a_track_after_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) cut |-> !change_track)
  else $error("tracking change handed on between a cancel and the host landing");

  a_ready_after_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) change_cancel |=> !change_ready)
  else $error("change ready in the cycle after a cancel");

  a_change_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      change_ready |-> !(change_track && change_off))
  else $error("change both a tracking change and the return to OFF");

  // Loop and sequencer as the change control expects them
  a_request_loop_on :
  assert property (@(posedge clk) disable iff (!rst_n) request |-> track_on)
  else $error("tracking pass asked for while the loop is off");

  a_loop_off_at_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      $fell(track_on) |-> $past(landed && off_pending))
  else $error("loop turned off away from the landing of a return to OFF");

endmodule

bind tbx_change tbx_change_sva #(
    .TONES(CFG.tones)
) u_formal_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .pending      (pending),
    .track_pending(track_pending),
    .off_pending  (off_pending),
    .cancel       (cancel),
    .track_start  (track_start),
    .stage_start  (table_req.stage_start),
    .stage_track  (table_req.stage_track),
    .stage_read   (table_rsp.bank_busy[table_req.stage_bank] && !table_rsp.clear_busy),
    .stage_busy   (table_rsp.stage_busy),
    .stage_ready  (table_rsp.stage_ready),
    .stage_write  (table_rsp.stage_wr.valid),
    .change_ready (time_req.change_ready),
    .change_track (time_req.change_track),
    .change_off   (time_req.change_off),
    .change_cancel(time_req.change_cancel),
    .landed       (time_rsp.landed),
    .track_on     (time_rsp.track_on),
    .request      (track_status.request)
);
