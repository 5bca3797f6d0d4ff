// Sign demodulator accumulators

module tbx_demod_acc
  import tbx_pkg::*;
#(
    parameter cfg_t CFG = CFG_PRODUCT,
    parameter type req_t = chan_word_t,
    parameter type rsp_t = struct packed {
      logic                       sat;
      logic signed [ACC_BITS-1:0] q;
      logic signed [ACC_BITS-1:0] i;
    }
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      load_terms,
    input  req_t                      chan,
    input  ref_sign_t [CFG.tones-1:0] sign,
    input  logic                      cmd_clear,
    input  logic                      cmd_accumulate,
    input  logic                      cmd_dump,
    input  logic                      drain_shift,
    output rsp_t                      drain_low,
    output rsp_t                      drain_high
);

  localparam int unsigned TONES = CFG.tones;
  localparam int unsigned SLOT_BITS = $clog2(TONES / CHANNELS);
  localparam int unsigned TERM_BITS = SAMPLE_BITS + 2;
  localparam int unsigned SUM_BITS = ACC_BITS + 1;
  localparam int unsigned LOW_BITS = SAMPLE_BITS;
  localparam int unsigned HIGH_BITS = SUM_BITS - LOW_BITS;
  localparam int unsigned TERM_HIGH_BITS = TERM_BITS - LOW_BITS;
  localparam int unsigned SIGN_PAIRS = 4;
  localparam logic signed [ACC_BITS-1:0] ACC_MAX = {1'b0, {(ACC_BITS - 1) {1'b1}}};
  localparam logic signed [ACC_BITS-1:0] ACC_MIN = {1'b1, {(ACC_BITS - 1) {1'b0}}};
  localparam logic signed [HIGH_BITS-1:0] HIGH_MAX = HIGH_BITS'(ACC_MAX >>> LOW_BITS);
  localparam logic signed [HIGH_BITS-1:0] HIGH_MIN = HIGH_BITS'(ACC_MIN >>> LOW_BITS);

  typedef logic signed [TERM_BITS-1:0] term_t;
  typedef logic signed [HIGH_BITS-1:0] high_t;
  typedef logic [LOW_BITS-1:0] low_t;

  // One accumulator, added in two halves
  typedef struct packed {
    high_t                            high;
    low_t                             low;
    logic                             carry;
    logic signed [TERM_HIGH_BITS-1:0] term_high;
  } part_t;

  // Term index {negate re, negate im}
  typedef enum logic [1:0] {
    TERM_RE_PLUS_IM  = 2'b00,
    TERM_RE_MINUS_IM = 2'b01,
    TERM_IM_MINUS_RE = 2'b10,
    TERM_NEG_SUM     = 2'b11
  } term_sel_e;

  term_t              term         [CHANNELS] [SIGN_PAIRS];
  part_t              acc_i        [   TONES];
  part_t              acc_q        [   TONES];
  logic               acc_saturated[   TONES];
  logic               high_pending;
  term_t              term_i       [   TONES];
  term_t              term_q       [   TONES];
  logic  [LOW_BITS:0] low_sum_i    [   TONES];
  logic  [LOW_BITS:0] low_sum_q    [   TONES];
  logic               clamping     [   TONES];
  high_t              high_next_i  [   TONES];
  high_t              high_next_q  [   TONES];
  rsp_t               dump         [   TONES];

  function automatic logic overflows(high_t high);
    return high[HIGH_BITS-1] != high[HIGH_BITS-2];
  endfunction

  // Halves after the clamp that an overflow at the previous index calls for
  function automatic low_t base_low(high_t high, low_t low);
    if (overflows(high)) begin
      return high[HIGH_BITS-1] ? '0 : '1;
    end
    return low;
  endfunction

  function automatic high_t base_high(high_t high);
    if (overflows(high)) begin
      return high[HIGH_BITS-1] ? HIGH_MIN : HIGH_MAX;
    end
    return high;
  endfunction

  function automatic logic signed [ACC_BITS-1:0] saturate(high_t high, low_t low);
    if (overflows(high)) begin
      return high[HIGH_BITS-1] ? ACC_MIN : ACC_MAX;
    end
    return {high[HIGH_BITS-2:0], low};
  endfunction

  // Four signed sums per channel, formed in the first cycle
  always_ff @(posedge clk) begin
    if (load_terms) begin
      for (int c = 0; c < CHANNELS; c++) begin
        term[c][TERM_RE_PLUS_IM]  <= term_t'(chan[c].re) + term_t'(chan[c].im);
        term[c][TERM_RE_MINUS_IM] <= term_t'(chan[c].re) - term_t'(chan[c].im);
        term[c][TERM_IM_MINUS_RE] <= term_t'(chan[c].im) - term_t'(chan[c].re);
        term[c][TERM_NEG_SUM]     <= -term_t'(chan[c].re) - term_t'(chan[c].im);
      end
    end
  end

  // Select by reference signs, then add the low halves now and the high halves next cycle
  always_comb begin
    for (int t = 0; t < TONES; t++) begin
      automatic logic [CHANNEL_BITS-1:0] channel = CHANNEL_BITS'(t >> SLOT_BITS);
      term_i[t] = term[channel][{sign[t].cos_neg, sign[t].sin_neg}];
      term_q[t] = term[channel][{!sign[t].sin_neg, sign[t].cos_neg}];
      low_sum_i[t] = {1'b0, base_low(acc_i[t].high, acc_i[t].low)} + {1'b0, low_t'(term_i[t])};
      low_sum_q[t] = {1'b0, base_low(acc_q[t].high, acc_q[t].low)} + {1'b0, low_t'(term_q[t])};
      clamping[t] = overflows(acc_i[t].high) || overflows(acc_q[t].high);
      high_next_i[t] = base_high(acc_i[t].high) + high_t'(acc_i[t].term_high) +
          high_t'(acc_i[t].carry);
      high_next_q[t] = base_high(acc_q[t].high) + high_t'(acc_q[t].term_high) +
          high_t'(acc_q[t].carry);
    end
  end

  // High halves follow each accumulation by one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_pending <= 1'b0;
    end else begin
      high_pending <= cmd_accumulate;
    end
  end

  // The low half of index j is added in its second cycle and the high half, with
  // the carry, in the first cycle of j + 1, which keeps every add to 17 bits. A sum
  // that overflowed is clamped on its way into the next addition.
  always_ff @(posedge clk) begin
    for (int t = 0; t < TONES; t++) begin
      if (cmd_clear) begin
        acc_i[t]         <= '0;
        acc_q[t]         <= '0;
        acc_saturated[t] <= 1'b0;
      end else if (high_pending) begin
        acc_i[t].high <= high_next_i[t];
        acc_q[t].high <= high_next_q[t];
      end else if (cmd_accumulate) begin
        {acc_i[t].carry, acc_i[t].low} <= low_sum_i[t];
        {acc_q[t].carry, acc_q[t].low} <= low_sum_q[t];
        acc_i[t].term_high <= term_i[t][TERM_BITS-1:LOW_BITS];
        acc_q[t].term_high <= term_q[t][TERM_BITS-1:LOW_BITS];
        acc_saturated[t] <= acc_saturated[t] || clamping[t];
      end
    end
  end

  // Dump the completed sums at a finish, then shift two tones a cycle towards the drain
  always_ff @(posedge clk) begin
    if (cmd_dump) begin
      for (int t = 0; t < TONES; t++) begin
        dump[t] <= '{
            sat: acc_saturated[t] || overflows(high_next_i[t]) || overflows(high_next_q[t]),
            q: saturate(high_next_q[t], acc_q[t].low),
            i: saturate(high_next_i[t], acc_i[t].low)
        };
      end
    end else if (drain_shift) begin
      for (int t = 0; t < TONES - 2; t++) begin
        dump[t] <= dump[t+2];
      end
    end
  end

  assign drain_low  = dump[0];
  assign drain_high = dump[1];

`ifndef SYNTHESIS
  a_accumulate_in_second_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_accumulate |-> !load_terms)
  else $error("accumulation outside the second cycle");

  a_clear_and_dump_in_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) (cmd_clear || cmd_dump) |-> load_terms)
  else $error("clear or dump outside the first cycle");

  a_clear_then_accumulate :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_clear |=> cmd_accumulate)
  else $error("window start without accumulation");

  a_no_dump_while_draining :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_dump |-> !drain_shift)
  else $error("dump while the drain is running");
`endif

endmodule
