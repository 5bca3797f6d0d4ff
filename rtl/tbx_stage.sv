// Staging pass and word divider

module tbx_stage
  import tbx_pkg::*;
#(
    parameter cfg_t CFG   = CFG_PRODUCT,
    parameter type  req_t = logic,
    parameter type  rsp_t = logic
) (
    input  logic clk,
    input  logic rst_n,
    input  req_t req,
    output rsp_t rsp
);

  localparam int unsigned TONES = CFG.tones;
  localparam int unsigned TONE_BITS = $clog2(TONES);
  localparam int unsigned PASS_CYCLES = TONES + STAGE_PIPE;
  localparam int unsigned STEP_BITS = $clog2(PASS_CYCLES + 1);
  localparam int unsigned QUOTIENT_BITS = 6;
  localparam int unsigned REDUCE_BITS = WINDOW_BITS + QUOTIENT_BITS - 1;
  localparam int unsigned SPLIT_STAGES = PHASE_BITS;
  localparam int unsigned OFFSET_STAGE = QUOTIENT_BITS;
  localparam int unsigned STAGES = QUOTIENT_BITS + 1 + SPLIT_STAGES;
  localparam int unsigned ENTRY_OFFSET_LSB = PHASE_BITS;
  localparam int unsigned ENTRY_AMP_LSB = 2 * PHASE_BITS;
  localparam int unsigned ENTRY_ENABLE = ENTRY_AMP_LSB + AMP_BITS;
  localparam logic [STEP_BITS-1:0] LAST_READ = STEP_BITS'(TONES - 1);
  localparam logic [STEP_BITS-1:0] LAST_STEP = STEP_BITS'(PASS_CYCLES - 1);
  localparam int unsigned XORSHIFT_A = 13;
  localparam int unsigned XORSHIFT_B = 17;
  localparam int unsigned XORSHIFT_C = 5;

  // One tone in the divider
  typedef struct packed {
    logic [TONE_INDEX_BITS-1:0] tone;
    logic [PHASE_BITS-1:0]      offset;
    logic [AMP_BITS-1:0]        amp;
    logic                       enable;
    logic [WINDOW_BITS-1:0]     rest;
    logic [WINDOW_BITS-1:0]     shift;
    logic [PHASE_BITS-1:0]      quotient;
  } item_t;

  logic                   busy;
  logic                   tracking;
  logic                   dither_on;
  logic  [ SEED_BITS-1:0] dither_state;
  logic  [ SEED_BITS-1:0] dither_next;
  logic  [PHASE_BITS-1:0] dither;
  logic  [ STEP_BITS-1:0] step;
  logic                   reading;
  logic                   advance;
  logic                   ready;
  logic  [ TONE_BITS-1:0] read_tone;
  logic                   read_valid;
  logic  [ TONE_BITS-1:0] data_tone;
  logic  [      STAGES:0] valid;
  item_t                  item         [STAGES+1];
  logic                   out_valid;
  // The offset has been added before the last stage, so its field is left unread there.
  /* verilator lint_off UNUSEDSIGNAL */
  item_t                  out;
  /* verilator lint_on UNUSEDSIGNAL */

  // Step through the pass
  // The step holds while the clear pass owns the RAMs, so tone k is read in cycle t_s + k.
  assign advance   = busy && !req.hold;
  assign reading   = advance && (step <= LAST_READ);
  assign read_tone = step[TONE_BITS-1:0];

  // A start during a tracking pass abandons that pass and begins the new one at once, so a commit
  // can cancel the tracking pass in the cycle in which its own pass starts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy  <= 1'b0;
      step  <= '0;
      ready <= 1'b0;
    end else if (req.cancel && !req.start) begin
      busy  <= 1'b0;
      step  <= '0;
      ready <= 1'b0;
    end else begin
      if (req.start) begin
        busy  <= 1'b1;
        step  <= '0;
        ready <= 1'b0;
      end else if (advance) begin
        step <= step + 1'b1;
        if (step == LAST_STEP) begin
          busy  <= 1'b0;
          ready <= 1'b1;
        end
      end
      if (req.landed) begin
        ready <= 1'b0;
      end
    end
  end

  // Note whether the pass asks the loop for offsets
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking <= 1'b0;
    end else if (req.start) begin
      tracking <= req.track;
    end
  end

  // Hold the plan of the pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dither_on <= 1'b0;
    end else if (req.start) begin
      dither_on <= req.plan.enable;
    end
  end

  // Step the dither generator once per tone
  // The generator steps as each tone reaches the last stage, which meets the tones in read order,
  // so the state never has to travel with a tone through the divider.
  always_comb begin
    dither_next = dither_state ^ (dither_state << XORSHIFT_A);
    dither_next = dither_next ^ (dither_next >> XORSHIFT_B);
    dither_next = dither_next ^ (dither_next << XORSHIFT_C);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dither_state <= '0;
    end else if (req.start) begin
      dither_state <= req.plan.seed;
    end else if (valid[STAGES]) begin
      dither_state <= dither_next;
    end
  end

  assign dither = dither_on ? dither_next[SEED_BITS-1-:PHASE_BITS] : '0;

  // Track the tone whose entry arrives from the RAM
  // A cancelled pass drops the tones still in flight, so none of them reaches the lanes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      valid      <= '0;
      out_valid  <= 1'b0;
    end else if (req.cancel || req.start) begin
      read_valid <= 1'b0;
      valid      <= '0;
      out_valid  <= 1'b0;
    end else begin
      read_valid <= reading;
      valid      <= {valid[STAGES-1:0], read_valid};
      out_valid  <= valid[STAGES];
    end
  end

  always_ff @(posedge clk) begin
    data_tone <= read_tone;
  end

  // Load the entry
  always_ff @(posedge clk) begin
    item[0].tone     <= TONE_INDEX_BITS'(data_tone);
    item[0].rest     <= req.rdata[PHASE_BITS-1:0];
    item[0].offset   <= req.rdata[ENTRY_OFFSET_LSB+:PHASE_BITS];
    item[0].amp      <= req.rdata[ENTRY_AMP_LSB+:AMP_BITS];
    item[0].enable   <= req.rdata[ENTRY_ENABLE];
    item[0].shift    <= '0;
    item[0].quotient <= '0;
  end

  // Take the tone's offset modulo N
  // The loop answers two cycles after the read, as the entry enters the first stage. A negative
  // offset is at least -N, so adding N once reduces it. The sweep offset is still taken at the
  // offset stage, because the sweep reduces its first step while the first tones are read.
  logic [WINDOW_BITS-1:0] pass_shift;

  always_comb begin
    if (req.pass_offset < 0) begin
      pass_shift = req.n + WINDOW_BITS'(req.pass_offset);
    end else begin
      pass_shift = WINDOW_BITS'(req.pass_offset);
    end
  end

  // Reduce w modulo N, add the sweep or tracking offset, then split w' x 2^16 by N
  // Each stage subtracts once. The first stages take N x 2^j off w for j = 5 down to 0, which
  // leaves w mod N because the quotient is below 64. The offset is already below N, so one
  // more subtraction reduces the sum. The rest form one quotient bit each.
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    if (stage == OFFSET_STAGE) begin : g_offset
      logic [WINDOW_BITS-1:0] shift;
      logic [  WINDOW_BITS:0] sum;
      logic [WINDOW_BITS+1:0] difference;

      assign shift      = tracking ? item[stage].shift : req.offset;
      assign sum        = {1'b0, item[stage].rest} + {1'b0, shift};
      assign difference = {1'b0, sum} - {2'b00, req.n};

      always_ff @(posedge clk) begin
        item[stage+1] <= item[stage];
        if (difference[WINDOW_BITS+1]) begin
          item[stage+1].rest <= sum[WINDOW_BITS-1:0];
        end else begin
          item[stage+1].rest <= difference[WINDOW_BITS-1:0];
        end
      end
    end else if (stage < QUOTIENT_BITS) begin : g_reduce
      localparam int unsigned SHIFT = QUOTIENT_BITS - 1 - stage;
      logic [REDUCE_BITS:0] divisor;
      logic [REDUCE_BITS:0] difference;

      assign divisor    = (REDUCE_BITS + 1)'(req.n) << SHIFT;
      assign difference = (REDUCE_BITS + 1)'(item[stage].rest) - divisor;

      always_ff @(posedge clk) begin
        item[stage+1] <= item[stage];
        if (!difference[REDUCE_BITS]) begin
          item[stage+1].rest <= difference[WINDOW_BITS-1:0];
        end
        if (stage == 0 && tracking) begin
          item[stage+1].shift <= pass_shift;
        end
      end
    end else begin : g_split
      logic [WINDOW_BITS+1:0] doubled;
      logic [WINDOW_BITS+1:0] difference;

      assign doubled    = {1'b0, item[stage].rest, 1'b0};
      assign difference = doubled - {2'b00, req.n};

      always_ff @(posedge clk) begin
        item[stage+1] <= item[stage];
        item[stage+1].quotient <= {
          item[stage].quotient[PHASE_BITS-2:0], !difference[WINDOW_BITS+1]
        };
        if (difference[WINDOW_BITS+1]) begin
          item[stage+1].rest <= doubled[WINDOW_BITS-1:0];
        end else begin
          item[stage+1].rest <= difference[WINDOW_BITS-1:0];
        end
      end
    end
  end

  // Dither the offset and drive the lane write
  always_ff @(posedge clk) begin
    out        <= item[STAGES];
    out.offset <= item[STAGES].offset + dither;
  end

  assign rsp.read            = reading;
  assign rsp.addr            = read_tone;
  assign rsp.pass_read       = reading && tracking;
  assign rsp.pass_tone       = TONE_INDEX_BITS'(read_tone);
  assign rsp.busy            = busy;
  assign rsp.ready           = ready;
  assign rsp.stage_wr.valid  = out_valid;
  assign rsp.stage_wr.tone   = out.tone;
  assign rsp.stage_wr.wq     = out.quotient;
  assign rsp.stage_wr.wr     = out.rest;
  assign rsp.stage_wr.offset = out.offset;
  assign rsp.stage_wr.amp    = out.amp;
  assign rsp.stage_wr.enable = out.enable;

`ifndef SYNTHESIS
  // Keep the reset off the sampled signals
  logic checks_off;
  assign checks_off = !rst_n;

  a_start_idle :
  assert property (@(posedge clk) disable iff (checks_off)
      req.start |-> tracking || (!busy && (!ready || req.landed || req.cancel)))
  else $error("tbx_stage: pass started while busy");

  a_abort_alone :
  assert property (@(posedge clk) disable iff (checks_off)
      (req.start && req.cancel) |-> tracking || !(busy || ready))
  else $error("tbx_stage: start and abort together");

  a_start_flushes :
  assert property (@(posedge clk) disable iff (checks_off)
      req.start |=> !read_valid && (valid == '0) && !out_valid)
  else $error("tbx_stage: a word of the previous pass survived a start");

  a_track_held :
  assert property (@(posedge clk) disable iff (checks_off)
      (busy && !req.start) |-> req.track == tracking)
  else $error("tbx_stage: tracking request changed during the pass");

  a_pass_offset_known :
  assert property (@(posedge clk) disable iff (checks_off)
      (tracking && valid[0]) |-> !$isunknown(req.pass_offset))
  else $error("tbx_stage: no offset two cycles after a tracking read");

  a_shift_range :
  assert property (@(posedge clk) disable iff (checks_off)
      (tracking && valid[OFFSET_STAGE]) |-> item[OFFSET_STAGE].shift < req.n)
  else $error("tbx_stage: offset of a tone not below N");

  a_offset_range :
  assert property (@(posedge clk) disable iff (checks_off) busy |-> req.offset < req.n)
  else $error("tbx_stage: sweep offset not below N");

  a_offset_steady :
  assert property (@(posedge clk) disable iff (checks_off) valid[OFFSET_STAGE] |-> $stable(
      req.offset
  ))
  else $error("tbx_stage: sweep offset changed while a tone passed");

  a_seed_nonzero :
  assert property (@(posedge clk) disable iff (checks_off)
      (req.start && req.plan.enable) |-> req.plan.seed != '0)
  else $error("tbx_stage: plan enabled with seed zero");

  a_n_legal :
  assert property (@(posedge clk) disable iff (checks_off) busy |-> req.n >= WINDOW_BITS'(N_MIN))
  else $error("tbx_stage: window length below the minimum");

  a_n_steady :
  assert property (@(posedge clk) disable iff (checks_off)
      (busy && $past(busy) && !req.start && !$past(req.start)) |-> $stable(req.n))
  else $error("tbx_stage: window length changed during the pass");

  a_split_range :
  assert property (@(posedge clk) disable iff (checks_off) out_valid |-> out.rest < req.n)
  else $error("tbx_stage: remainder not below N");

  a_ready_after_writes :
  assert property (@(posedge clk) disable iff (checks_off) $rose(
      ready
  ) |-> (valid == '0) && !out_valid)
  else $error("tbx_stage: ready before the last write");
`endif

endmodule
