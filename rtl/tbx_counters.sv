// Saturating event counters

module tbx_counters #(
    parameter int unsigned COUNTERS = 1,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned EVENT_BITS = 1,
    localparam int unsigned INDEX_BITS = (COUNTERS > 1) ? $clog2(COUNTERS) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  clear,
    input  logic [INDEX_BITS-1:0] select,
    input  logic [  COUNTERS-1:0][EVENT_BITS-1:0] events,
    output logic [     WIDTH-1:0] value
);

  logic [     WIDTH-1:0] counter       [COUNTERS];
  logic [  COUNTERS-1:0][EVENT_BITS-1:0] event_bits;
  logic [INDEX_BITS-1:0] counter_index;
  logic [     WIDTH-1:0] counter_value;

  assign counter_index = select;
  assign event_bits    = events;

  // Select the counter to read
  always_comb begin
    counter_value = '0;
    for (int index = 0; index < COUNTERS; index++) begin
      if (counter_index == INDEX_BITS'(index)) begin
        counter_value = counter[index];
      end
    end
  end

  assign value = counter_value;

  // Count events
  // A clearing write leaves the count at the events of its own cycle. Every sum is formed from
  // the counter alone and the events only select one, so an event arriving late in the cycle
  // does not ripple through an adder.
  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    if (EVENT_BITS == 1) begin : g_single
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          counter[index] <= '0;
        end else if (clear && counter_index == INDEX_BITS'(index)) begin
          counter[index] <= WIDTH'(event_bits[index]);
        end else if (event_bits[index] != '0 && counter[index] != '1) begin
          counter[index] <= counter[index] + 1'b1;
        end
      end
    end else begin : g_multiple
      localparam int unsigned STEPS = 1 << EVENT_BITS;
      logic [WIDTH-1:0] stepped [STEPS];

      for (genvar step = 0; step < STEPS; step++) begin : g_step
        logic [WIDTH:0] sum;
        assign sum = {1'b0, counter[index]} + (WIDTH + 1)'(step);
        assign stepped[step] = sum[WIDTH] ? '1 : sum[WIDTH-1:0];
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          counter[index] <= '0;
        end else if (clear && counter_index == INDEX_BITS'(index)) begin
          counter[index] <= WIDTH'(event_bits[index]);
        end else begin
          counter[index] <= stepped[event_bits[index]];
        end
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
        (counter[index] == '1 && !(clear && counter_index == INDEX_BITS'(index)))
        |=> counter[index] == '1)
    else $error("tbx_counters: counter %0d wrapped", index);
  end
`endif

endmodule
