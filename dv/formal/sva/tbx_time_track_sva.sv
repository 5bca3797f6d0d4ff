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

  localparam logic [2:0] FAR = 3'd7;

  logic       cut;
  logic       watch;
  logic [2:0] begun_q;
  logic [2:0] begun;
  logic       ready_before;
  logic [1:0] owed;

  // Count the channel samples begun since a cancel, a counter load as many as the watch needs
  assign begun = (begun_q == FAR) ? begun_q : begun_q + 3'(cs_first);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut     <= 1'b0;
      watch   <= 1'b0;
      begun_q <= '0;
    end else begin
      if (change_cancel) begin
        cut <= 1'b1;
      end else if (landed) begin
        cut <= 1'b0;
      end
      if (change_cancel) begin
        watch <= 1'b1;
      end else if (!cut && change_track) begin
        watch <= 1'b0;
      end
      if (change_cancel) begin
        begun_q <= '0;
      end else if (load) begin
        begun_q <= FAR;
      end else begin
        begun_q <= begun;
      end
    end
  end

  // Count the tracking landings owed, one for each tracking change whose pass has completed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_before <= 1'b0;
      owed         <= '0;
    end else begin
      ready_before <= change_ready;
      if (change_ready && !ready_before && change_track) begin
        if (!track_landed && owed != 2'd3) begin
          owed <= owed + 1'b1;
        end
      end else if (track_landed && owed != '0) begin
        owed <= owed - 1'b1;
      end
    end
  end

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
