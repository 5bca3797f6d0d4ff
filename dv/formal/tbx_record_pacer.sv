// Record pacing of the result buffer

module tbx_record_pacer #(
    parameter int unsigned TONES = 16,
    parameter int unsigned RECORD_LEAD = 18,
    parameter int unsigned TONE_BITS = $clog2(TONES),
    parameter int unsigned LEAD_BITS = $clog2(RECORD_LEAD + 1)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 take,
    input  logic                 go,
    output logic                 awaiting,
    output logic [LEAD_BITS-1:0] lead,
    output logic                 sending,
    output logic [TONE_BITS-1:0] tone
);

  // Send the records of a taken frame, 1 to RECORD_LEAD cycles after the take
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awaiting <= 1'b0;
      lead     <= '0;
      sending  <= 1'b0;
      tone     <= '0;
    end else begin
      if (take) begin
        awaiting <= 1'b1;
        lead     <= LEAD_BITS'(1);
      end else if (awaiting && !sending) begin
        lead <= lead + 1'b1;
      end
      if (awaiting && !sending && (go || lead == LEAD_BITS'(RECORD_LEAD))) begin
        sending <= 1'b1;
        tone    <= '0;
      end else if (sending) begin
        tone <= tone + 1'b1;
        if (tone == TONE_BITS'(TONES - 1)) begin
          sending  <= 1'b0;
          awaiting <= 1'b0;
        end
      end
    end
  end

endmodule
