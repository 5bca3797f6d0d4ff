// Tracking landings after a cancel

module tbx_landing_follower (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       cs_first,
    input  logic       load,
    input  logic       change_cancel,
    input  logic       change_track,
    input  logic       change_ready,
    input  logic       landed,
    input  logic       track_landed,
    output logic       watch,
    output logic [2:0] begun,
    output logic [1:0] owed
);

  localparam logic [2:0] FAR = 3'd7;

  logic       cut;
  logic [2:0] begun_q;
  logic       ready_before;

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

endmodule
