// Event counters

module tbx_counters
  import tbx_pkg::*;
#(
    parameter type req_t = counter_req_t,
    parameter type rsp_t = counter_rsp_t
) (
    input  logic clk,
    input  logic rst_n,
    input  req_t req,
    output rsp_t rsp
);

  localparam int unsigned COUNTERS = $bits(events_t);

  logic [        31:0] counter       [COUNTERS];
  logic [COUNTERS-1:0] event_bits;
  logic [         2:0] counter_index;
  logic [        31:0] counter_value;

  assign counter_index = req.index;

  // Select the counter to read
  always_comb begin
    counter_value = '0;
    for (int index = 0; index < COUNTERS; index++) begin
      if (counter_index == 3'(index)) begin
        counter_value = counter[index];
      end
    end
  end

  assign rsp.value = counter_value;

  // Count events
  // A clearing write and an event in the same cycle leave the count at one.
  assign event_bits = {
    req.events.saturated,
    req.events.frame,
    req.events.win_abort,
    req.events.drop,
    req.events.overrange,
    req.events.synth_clip,
    req.events.csum_clip
  };

  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter[index] <= '0;
      end else if (req.write && counter_index == 3'(index)) begin
        counter[index] <= 32'(event_bits[index]);
      end else if (event_bits[index] && counter[index] != '1) begin
        counter[index] <= counter[index] + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Keep the reset off the sampled signals
  logic checks_off;
  assign checks_off = !rst_n;

  // Saturation
  for (genvar index = 0; index < COUNTERS; index++) begin : g_check
    a_counter_holds_full :
    assert property (@(posedge clk) disable iff (checks_off)
        (counter[index] == '1 && !(req.write && counter_index == 3'(index)))
        |=> counter[index] == '1)
    else $error("tbx_counters: counter %0d wrapped", index);
  end
`endif

endmodule
