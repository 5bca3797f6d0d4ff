// Loop and change control together

module tbx_top_track_sva (
    input logic clk,
    input logic rst_n,
    input logic request,
    input logic track_start,
    input logic cancel
);

  // Start a tracking pass for every request that no commit or return to OFF cancels
  // Otherwise the loop would wait for a landing that never comes.
  a_request_taken :
  assert property (@(posedge clk) disable iff (!rst_n) request |-> track_start || cancel)
  else $error("tracking pass asked for but neither started nor cancelled");

endmodule

bind tbx_top tbx_top_track_sva u_track_sva (
    .clk        (clk),
    .rst_n      (rst_sync_n),
    .request    (track_status.request),
    .track_start(u_regs.u_change.track_start),
    .cancel     (u_regs.u_change.cancel)
);
