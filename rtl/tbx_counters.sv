// Saturating event counters

module tbx_counters #(
    parameter int unsigned COUNTERS = 1,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned EVENT_BITS = 1,
    // Counters step by the low STEP_BITS bits of their events, or by the whole event value when
    // marked in SUMMED
    parameter int unsigned STEP_BITS = EVENT_BITS,
    parameter logic [COUNTERS-1:0] SUMMED = '0,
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
  // A stepped counter ignores the event bits above STEP_BITS.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  COUNTERS-1:0][EVENT_BITS-1:0] event_bits;
  /* verilator lint_on UNUSEDSIGNAL */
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
  // A clearing write leaves the count at the events of its own cycle. Each sum adds into the low
  // bits and takes the high bits from one increment of the counter alone, chosen by the carry. A
  // stepped counter forms every sum ahead and its events only select one, so an event arriving
  // late in the cycle does not ripple through an adder. A summed counter adds its events into its
  // low EVENT_BITS bits only.
  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    if (!SUMMED[index] && STEP_BITS == 1) begin : g_single
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          counter[index] <= '0;
        end else if (clear && counter_index == INDEX_BITS'(index)) begin
          counter[index] <= WIDTH'(event_bits[index][0]);
        end else if (event_bits[index][0] && counter[index] != '1) begin
          counter[index] <= counter[index] + 1'b1;
        end
      end
    end else begin : g_added
      localparam int unsigned LOW_BITS = SUMMED[index] ? EVENT_BITS : STEP_BITS;
      localparam int unsigned STEPS = SUMMED[index] ? 1 : (1 << STEP_BITS);

      logic [WIDTH-LOW_BITS-1:0] high_next;
      logic                      high_full;
      logic [LOW_BITS:0]         low_sum [STEPS];
      logic [WIDTH-1:0]          stepped [STEPS];
      logic [WIDTH-1:0]          counted;

      assign high_next = counter[index][WIDTH-1:LOW_BITS] + 1'b1;
      assign high_full = &counter[index][WIDTH-1:LOW_BITS];

      for (genvar step = 0; step < STEPS; step++) begin : g_step
        if (SUMMED[index]) begin : g_events
          assign low_sum[step] = {1'b0, counter[index][LOW_BITS-1:0]}
              + (LOW_BITS + 1)'(event_bits[index]);
        end else begin : g_constant
          assign low_sum[step] = {1'b0, counter[index][LOW_BITS-1:0]} + (LOW_BITS + 1)'(step);
        end

        always_comb begin
          if (!low_sum[step][LOW_BITS]) begin
            stepped[step] = {counter[index][WIDTH-1:LOW_BITS], low_sum[step][LOW_BITS-1:0]};
          end else if (high_full) begin
            stepped[step] = '1;
          end else begin
            stepped[step] = {high_next, low_sum[step][LOW_BITS-1:0]};
          end
        end
      end

      if (SUMMED[index]) begin : g_summed
        assign counted = stepped[0];
      end else begin : g_stepped
        assign counted = stepped[event_bits[index][STEP_BITS-1:0]];
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          counter[index] <= '0;
        end else if (clear && counter_index == INDEX_BITS'(index)) begin
          counter[index] <= SUMMED[index] ? WIDTH'(event_bits[index])
                                          : WIDTH'(event_bits[index][STEP_BITS-1:0]);
        end else begin
          counter[index] <= counted;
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
