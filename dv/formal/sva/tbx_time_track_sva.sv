// Sequencer checks of the tracking-change protocol

module tbx_time_track_sva (
    input logic clk,
    input logic rst_n,
    input logic cs_first,
    input logic load,
    input logic change_cancel,
    input logic change_track,
    input logic change_ready,
    input logic landed,
    input logic track_landed
);

  logic       watch;
  logic [2:0] begun;
  logic [1:0] owed;

  // Follow the cancels, the channel samples begun since and the tracking landings owed
  tbx_landing_follower u_follow (
      .clk          (clk),
      .rst_n        (rst_n),
      .cs_first     (cs_first),
      .load         (load),
      .change_cancel(change_cancel),
      .change_track (change_track),
      .change_ready (change_ready),
      .landed       (landed),
      .track_landed (track_landed),
      .watch        (watch),
      .begun        (begun),
      .owed         (owed)
  );

  a_no_landing_after_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) !(watch && track_landed && begun >= 3'd4))
  else $error("tracking landing four or more channel samples after a cancel");

  a_one_landing_per_change :
  assert property (@(posedge clk) disable iff (!rst_n) track_landed |-> owed != '0)
  else $error("tracking landing without a completed tracking change");

endmodule

bind tbx_time tbx_time_track_sva u_track_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .cs_first     (cs_first),
    .load         (load_go),
    .change_cancel(req.change_cancel),
    .change_track (req.change_track),
    .change_ready (req.change_ready),
    .landed       (rsp.landed),
    .track_landed (rsp.track_landed)
);
