// Staging pass against its mutant, tracking flag

module tbx_stage_track_miter
  import tbx_pkg::*;
#(
    localparam cfg_t CFG = CFG_SMALL,
    localparam int unsigned TONE_BITS = $clog2(CFG.tones),
    localparam int unsigned ENTRY_BITS = 2 * PHASE_BITS + AMP_BITS + 1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                start,
    input logic                                cancel,
    input logic                                hold,
    input logic                                landed,
    input logic        [      WINDOW_BITS-1:0] n,
    input logic        [      WINDOW_BITS-1:0] offset,
    input logic                                track,
    input logic signed [TRACK_OFFSET_BITS-1:0] pass_offset,
    input logic        [       ENTRY_BITS-1:0] rdata,
    input plan_t                               plan
);

  // Request and response as the table declares them
  typedef struct packed {
    logic                                start;
    logic                                cancel;
    logic                                hold;
    logic                                landed;
    logic        [WINDOW_BITS-1:0]       n;
    logic        [WINDOW_BITS-1:0]       offset;
    logic                                track;
    logic signed [TRACK_OFFSET_BITS-1:0] pass_offset;
    logic        [ENTRY_BITS-1:0]        rdata;
    plan_t                               plan;
  } stage_req_t;

  typedef struct packed {
    logic                       read;
    logic [TONE_BITS-1:0]       addr;
    logic                       busy;
    logic                       ready;
    stage_wr_t                  stage_wr;
    logic                       pass_read;
    logic [TONE_INDEX_BITS-1:0] pass_tone;
  } stage_rsp_t;

  localparam int unsigned STAGES = 6 + 1 + PHASE_BITS;

  stage_req_t req;
  stage_rsp_t gold_rsp;
  stage_rsp_t gate_rsp;
  logic       started = 1'b0;

  assign req = '{
          start: start,
          cancel: cancel,
          hold: hold,
          landed: landed,
          n: n,
          offset: offset,
          track: track,
          pass_offset: pass_offset,
          rdata: rdata,
          plan: plan
      };

  tbx_stage #(
      .CFG  (CFG),
      .req_t(stage_req_t),
      .rsp_t(stage_rsp_t)
  ) gold (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req),
      .rsp  (gold_rsp)
  );

  tbx_stage_gate #(
      .CFG  (CFG),
      .req_t(stage_req_t),
      .rsp_t(stage_rsp_t)
  ) gate (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req),
      .rsp  (gate_rsp)
  );

  // Reset once at the start, then let reset come and go
  always_ff @(posedge clk) started <= 1'b1;

  // Start both copies in reset from the same state
  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (gold.data_tone == gate.data_tone);
      assume (gold.out == gate.out);
      for (int stage = 0; stage <= STAGES; stage++) begin
        assume (gold.item[stage] == gate.item[stage]);
      end
    end
  end

  // Compare every output out of reset
  // A staging word is compared with its valid bit, because the lanes take it only then.
  always_comb begin
    if (started && rst_n) begin
      assert (gold_rsp.read == gate_rsp.read);
      assert (gold_rsp.addr == gate_rsp.addr);
      assert (gold_rsp.busy == gate_rsp.busy);
      assert (gold_rsp.ready == gate_rsp.ready);
      assert (gold_rsp.pass_read == gate_rsp.pass_read);
      assert (gold_rsp.pass_tone == gate_rsp.pass_tone);
      assert (gold_rsp.stage_wr.valid == gate_rsp.stage_wr.valid);
      if (gold_rsp.stage_wr.valid) assert (gold_rsp.stage_wr == gate_rsp.stage_wr);
    end
  end

  // Hold every register of both copies equal but the tracking flag, which may differ only before
  // the first start, and the words that no valid bit marks, so that the comparison is inductive
  logic quiet;

  assign quiet = !gold.busy && !gold.ready && !gold.read_valid && gold.valid == '0
      && !gold.out_valid;

  always_comb begin
    if (started) begin
      assert (gold.busy == gate.busy);
      assert (gold.step == gate.step);
      assert (gold.ready == gate.ready);
      assert (gold.tracking == gate.tracking || quiet);
      assert (gold.read_valid == gate.read_valid);
      assert (gold.data_tone == gate.data_tone);
      assert (gold.valid == gate.valid);
      assert (gold.out_valid == gate.out_valid);
      assert (gold.out == gate.out || !gold.out_valid);
      for (int stage = 0; stage <= STAGES; stage++) begin
        assert (gold.item[stage] == gate.item[stage] || !gold.valid[stage]);
      end
    end
  end

endmodule
