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
  localparam int unsigned ADDEND_BITS = TERM_HIGH_BITS + 1;
  localparam logic signed [ACC_BITS-1:0] ACC_MAX = {1'b0, {(ACC_BITS - 1) {1'b1}}};
  localparam logic signed [ACC_BITS-1:0] ACC_MIN = {1'b1, {(ACC_BITS - 1) {1'b0}}};
  localparam logic signed [HIGH_BITS-1:0] HIGH_MAX = HIGH_BITS'(ACC_MAX >>> LOW_BITS);
  localparam logic signed [HIGH_BITS-1:0] HIGH_MIN = HIGH_BITS'(ACC_MIN >>> LOW_BITS);

  typedef logic signed [TERM_BITS-1:0] term_t;
  typedef logic signed [HIGH_BITS-1:0] high_t;
  typedef logic [LOW_BITS-1:0] low_t;
  typedef logic signed [ADDEND_BITS-1:0] addend_t;

  // One accumulator, added in two halves. The high half is kept clamped, with a flag
  // for the overflow that the clamp stands for.
  typedef struct packed {
    high_t                            high;
    logic                             over;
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

  term_t                term         [CHANNELS] [SIGN_PAIRS];
  part_t                acc_i        [   TONES];
  part_t                acc_q        [   TONES];
  logic                 acc_saturated[   TONES];
  logic                 high_pending;
  term_t                term_i       [   TONES];
  term_t                term_q       [   TONES];
  logic    [LOW_BITS:0] low_sum_i    [   TONES];
  logic    [LOW_BITS:0] low_sum_q    [   TONES];
  logic                 clamping     [   TONES];
  high_t                high_next_i  [   TONES];
  high_t                high_next_q  [   TONES];
  addend_t              addend_i     [   TONES];
  addend_t              addend_q     [   TONES];
  logic                 above_i      [   TONES];
  logic                 above_q      [   TONES];
  logic                 below_i      [   TONES];
  logic                 below_q      [   TONES];
  rsp_t                 dump         [   TONES];

  // Low half after the clamp that an overflow at the previous index calls for
  function automatic low_t base_low(logic over, logic negative, low_t low);
    if (over) begin
      return negative ? '0 : '1;
    end
    return low;
  endfunction

  // The stored high half lies within the clamp range and the pending addend within
  // -2 to 2, so an overflow of their sum is told from the stored half and the addend.
  // The clamp then does not wait for the carry chain.
  function automatic addend_t addend_of(logic signed [TERM_HIGH_BITS-1:0] term_high, logic carry);
    return ADDEND_BITS'(term_high) + ADDEND_BITS'({1'b0, carry});
  endfunction

  function automatic logic passes_max(high_t high, addend_t addend);
    return (high == HIGH_MAX && addend >= 1) || (high == HIGH_MAX - 1 && addend == 2);
  endfunction

  function automatic logic passes_min(high_t high, addend_t addend);
    return (high == HIGH_MIN && addend <= -1) || (high == HIGH_MIN + 1 && addend == -2);
  endfunction

  function automatic high_t clamp_high(logic above, logic below, high_t high);
    if (above) begin
      return HIGH_MAX;
    end
    if (below) begin
      return HIGH_MIN;
    end
    return high;
  endfunction

  function automatic logic signed [ACC_BITS-1:0] saturate(logic above, logic below,
                                                          logic [HIGH_BITS-2:0] kept, low_t low);
    if (above) begin
      return ACC_MAX;
    end
    if (below) begin
      return ACC_MIN;
    end
    return {kept, low};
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
      low_sum_i[t] = {1'b0, base_low(acc_i[t].over, acc_i[t].high[HIGH_BITS-1], acc_i[t].low)} +
          {1'b0, low_t'(term_i[t])};
      low_sum_q[t] = {1'b0, base_low(acc_q[t].over, acc_q[t].high[HIGH_BITS-1], acc_q[t].low)} +
          {1'b0, low_t'(term_q[t])};
      clamping[t] = acc_i[t].over || acc_q[t].over;
      high_next_i[t] = acc_i[t].high + high_t'(acc_i[t].term_high) + high_t'(acc_i[t].carry);
      high_next_q[t] = acc_q[t].high + high_t'(acc_q[t].term_high) + high_t'(acc_q[t].carry);
      addend_i[t] = addend_of(acc_i[t].term_high, acc_i[t].carry);
      above_i[t] = passes_max(acc_i[t].high, addend_i[t]);
      addend_q[t] = addend_of(acc_q[t].term_high, acc_q[t].carry);
      above_q[t] = passes_max(acc_q[t].high, addend_q[t]);
      below_i[t] = passes_min(acc_i[t].high, addend_i[t]);
      below_q[t] = passes_min(acc_q[t].high, addend_q[t]);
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
  // that overflowed is clamped as it is stored, so that the dump path starts from a
  // plain register, and its low half is clamped on its way into the next addition.
  always_ff @(posedge clk) begin
    for (int t = 0; t < TONES; t++) begin
      if (cmd_clear) begin
        acc_i[t]         <= '0;
        acc_q[t]         <= '0;
        acc_saturated[t] <= 1'b0;
      end else if (high_pending) begin
        acc_i[t].high <= clamp_high(above_i[t], below_i[t], high_next_i[t]);
        acc_q[t].high <= clamp_high(above_q[t], below_q[t], high_next_q[t]);
        acc_i[t].over <= above_i[t] || below_i[t];
        acc_q[t].over <= above_q[t] || below_q[t];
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
            sat: acc_saturated[t] || above_i[t] || below_i[t] || above_q[t] || below_q[t],
            q: saturate(above_q[t], below_q[t], high_next_q[t][HIGH_BITS-2:0], acc_q[t].low),
            i: saturate(above_i[t], below_i[t], high_next_i[t][HIGH_BITS-2:0], acc_i[t].low)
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
  logic load_terms_q;
  logic short_sample_q;
  logic cleared;

  // Find a channel sample that a counter load shortens to one cycle
  // Its first cycle is followed by another first cycle, so a window that starts in it gets no
  // accumulation. That window is discarded at the load. The mark is kept in a flop, because
  // disable iff acts on any pulse of its expression, and a gate of two flops can pulse while they
  // update.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_terms_q   <= 1'b0;
      short_sample_q <= 1'b0;
    end else begin
      load_terms_q   <= load_terms;
      short_sample_q <= load_terms && load_terms_q;
    end
  end

  // Note the first window start after reset
  // The accumulators are not reset, and they are neither read nor added to before that start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared <= 1'b0;
    end else if (cmd_clear) begin
      cleared <= 1'b1;
    end
  end

  a_accumulate_in_second_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_accumulate |-> !load_terms)
  else $error("accumulation outside the second cycle");

  a_clear_and_dump_in_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) (cmd_clear || cmd_dump) |-> load_terms)
  else $error("clear or dump outside the first cycle");

  a_clear_then_accumulate :
  assert property (@(posedge clk) disable iff (!rst_n || short_sample_q || (load_terms && load_terms_q))
      cmd_clear |=> cmd_accumulate)
  else $error("window start without accumulation");

  a_accumulate_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) (cmd_accumulate || cmd_dump) |-> cleared)
  else $error("accumulators used before the first window start");

  // Compare through a signed copy, because a simulator may read a struct member as unsigned
  high_t high_first;
  assign high_first = acc_i[0].high;

  a_high_in_clamp_range :
  assert property (@(posedge clk) disable iff (!rst_n) cleared && !$isunknown(
      high_first
  ) |-> (high_first >= HIGH_MIN) && (high_first <= HIGH_MAX))
  else $error("stored high half outside the clamp range");

  a_no_dump_while_draining :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_dump |-> !drain_shift)
  else $error("dump while the drain is running");
`endif

endmodule
