// Tone quality monitor

module tbx_qmon
  import tbx_pkg::*;
#(
    parameter cfg_t CFG   = CFG_PRODUCT,
    parameter type  req_t = rec_t,
    parameter type  rsp_t = rec_t
) (
    input  logic        clk,
    input  logic        rst_n,
    // The statistics are not built yet.
    /* verilator lint_off UNUSEDSIGNAL */
    input  mon_cfg_t    cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  req_t        in,
    output rsp_t        out,
    output mon_events_t events
);

  localparam int unsigned TONES = CFG.tones;
  localparam int unsigned LATENCY = 2;

  // Per-tone verdict of the running statistics
  typedef struct packed {
    logic glitch;
    logic substituted;
    logic warmup;
  } verdict_t;

  req_t           lookup_q;
  logic           lookup_valid_q;
  logic           lookup_first_q;
  logic           lookup_last_q;
  verdict_t       verdict;
  logic     [7:0] merged_flags;
  rsp_t           merge_q;
  logic           merge_valid_q;
  logic           merge_first_q;
  logic           merge_last_q;

  // Register the record for the statistics lookup
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
      lookup_first_q <= 1'b0;
      lookup_last_q  <= 1'b0;
    end else begin
      lookup_valid_q <= in.valid;
      lookup_first_q <= in.valid && in.first;
      lookup_last_q  <= in.valid && in.last;
    end
  end

  // Keep its data
  always_ff @(posedge clk) begin
    lookup_q <= in;
  end

  // The statistics are not built yet, so no tone is judged
  assign verdict = '{glitch: 1'b0, substituted: 1'b0, warmup: 1'b0};

  // Register the merged record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid_q <= 1'b0;
      merge_first_q <= 1'b0;
      merge_last_q  <= 1'b0;
    end else begin
      merge_valid_q <= lookup_valid_q;
      merge_first_q <= lookup_first_q;
      merge_last_q  <= lookup_last_q;
    end
  end

  // Merge the flag byte
  always_comb begin
    merged_flags = '0;
    merged_flags[FLAG_OVERRANGE] = lookup_q.hdr.win_flags[FLAG_OVERRANGE];
    merged_flags[FLAG_CLIP] = lookup_q.hdr.win_flags[FLAG_CLIP];
    merged_flags[FLAG_RECONFIG] = lookup_q.hdr.win_flags[FLAG_RECONFIG];
    merged_flags[FLAG_SATURATED] = lookup_q.flags[FLAG_SATURATED];
    merged_flags[FLAG_GLITCH] = verdict.glitch;
    merged_flags[FLAG_SUBSTITUTED] = verdict.substituted;
    merged_flags[FLAG_WARMUP] = verdict.warmup;
  end

  // Keep its data with the merged flags
  always_ff @(posedge clk) begin
    merge_q <= lookup_q;
    merge_q.flags <= merged_flags;
  end

  assign events = '0;

  // Drive the record out
  always_comb begin
    out       = merge_q;
    out.valid = merge_valid_q;
    out.first = merge_first_q;
    out.last  = merge_last_q;
  end

`ifndef SYNTHESIS
  // Gate the checks through a net of their own, so that lint sees rst_n as asynchronous only
  logic checks_off;
  assign checks_off = !rst_n;

  logic [TONE_INDEX_BITS:0] tone_count_q;

  // Count records of the frame in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tone_count_q <= '0;
    end else if (in.valid) begin
      tone_count_q <= in.last ? '0 : tone_count_q + 1'b1;
    end
  end

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (checks_off) in.valid |-> ##LATENCY out.valid)
  else $error("tbx_qmon: record lost in the pipeline");

  a_no_extra_record :
  assert property (@(posedge clk) disable iff (checks_off) !in.valid |-> ##LATENCY !out.valid)
  else $error("tbx_qmon: record appeared in the pipeline");

  a_contiguous :
  assert property (@(posedge clk) disable iff (checks_off)
    in.valid && !in.last |=> in.valid && !in.first)
  else $error("tbx_qmon: gap inside a frame");

  a_first_at_tone_zero :
  assert property (@(posedge clk) disable iff (checks_off)
    in.valid |-> (in.first == (tone_count_q == 0)))
  else $error("tbx_qmon: first marker away from tone 0");

  a_last_at_final_tone :
  assert property (@(posedge clk) disable iff (checks_off)
    in.valid |-> (in.last == (tone_count_q == (TONE_INDEX_BITS + 1)'(TONES - 1))))
  else $error("tbx_qmon: last marker away from the final tone");

  a_upper_flags_clear :
  assert property (@(posedge clk) disable iff (checks_off) out.valid |-> out.flags[7] == 1'b0)
  else $error("tbx_qmon: reserved flag bit set");
`endif

endmodule
