// Tone table banks

module tbx_table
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
  localparam int unsigned BANKS = 2;
  localparam int unsigned ENTRY_BITS = 2 * PHASE_BITS + AMP_BITS + 1;
  localparam logic [TONE_BITS-1:0] LAST_TONE = TONE_BITS'(TONES - 1);

  typedef enum logic [1:0] {
    TABLE_IDLE,
    TABLE_WAIT,
    TABLE_DONE
  } table_state_e;

  // Staging pass interface
  typedef struct packed {
    logic                   start;
    logic                   cancel;
    logic                   hold;
    logic                   landed;
    logic [WINDOW_BITS-1:0] n;
    logic [WINDOW_BITS-1:0] offset;
    logic                   track;
    logic signed [TRACK_OFFSET_BITS-1:0] pass_offset;
    logic [ENTRY_BITS-1:0]  rdata;
    plan_t                  plan;
  } stage_req_t;

  typedef struct packed {
    logic                 read;
    logic [TONE_BITS-1:0] addr;
    logic                 busy;
    logic                 ready;
    stage_wr_t            stage_wr;
    logic                 pass_read;
    logic [TONE_INDEX_BITS-1:0] pass_tone;
  } stage_rsp_t;

  logic                          clear_busy;
  logic         [ TONE_BITS-1:0] clear_tone;
  table_state_e                  table_state;
  logic                          read_bank;
  logic         [ENTRY_BITS-1:0] read_entry;
  logic         [     BANKS-1:0] bank_busy;
  logic         [     BANKS-1:0] ram_en;
  logic         [     BANKS-1:0] ram_we;
  logic         [ TONE_BITS-1:0] ram_addr    [BANKS];
  logic         [ENTRY_BITS-1:0] ram_wdata   [BANKS];
  logic         [ENTRY_BITS-1:0] ram_rdata   [BANKS];
  stage_req_t                    stage_req;
  stage_rsp_t                    stage_rsp;

  // Clear both banks after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_busy <= 1'b1;
      clear_tone <= '0;
    end else if (clear_busy) begin
      clear_tone <= clear_tone + 1'b1;
      if (clear_tone == LAST_TONE) begin
        clear_busy <= 1'b0;
      end
    end
  end

  // Read a table entry for the host
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_state <= TABLE_IDLE;
      read_bank   <= 1'b0;
    end else begin
      unique case (table_state)
        TABLE_IDLE: begin
          if (req.host_en && !req.host_we) begin
            table_state <= TABLE_WAIT;
            read_bank   <= req.table_bank;
          end
        end
        TABLE_WAIT: table_state <= TABLE_DONE;
        default: begin
          if (req.complete) begin
            table_state <= TABLE_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (table_state == TABLE_WAIT) begin
      read_entry <= ram_rdata[read_bank];
    end
  end

  // Share each bank between clear pass, staging pass and host
  // The clear pass comes first and the staging pass next, so the host waits for both.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic stage_here;
    logic host_here;

    assign stage_here = stage_rsp.read && (req.stage_bank == 1'(bank));
    assign host_here = req.host_en && (req.table_bank == 1'(bank));
    assign bank_busy[bank] = clear_busy || stage_here;
    assign ram_en[bank] = clear_busy || stage_here || host_here;
    assign ram_we[bank] = clear_busy || (host_here && req.host_we);

    always_comb begin
      if (clear_busy) begin
        ram_addr[bank]  = clear_tone;
        ram_wdata[bank] = '0;
      end else if (stage_here) begin
        ram_addr[bank]  = stage_rsp.addr;
        ram_wdata[bank] = req.host_entry;
      end else begin
        ram_addr[bank]  = req.table_tone;
        ram_wdata[bank] = req.host_entry;
      end
    end

    tbx_ram_sp #(
        .DEPTH(TONES),
        .WIDTH(ENTRY_BITS)
    ) u_bank (
        .clk  (clk),
        .en   (ram_en[bank]),
        .we   (ram_we[bank]),
        .addr (ram_addr[bank]),
        .wdata(ram_wdata[bank]),
        .rdata(ram_rdata[bank])
    );
  end

  // Staging pass
  assign stage_req.start  = req.stage_start;
  assign stage_req.cancel = req.stage_cancel;
  assign stage_req.hold   = clear_busy;
  assign stage_req.landed = req.landed;
  assign stage_req.n      = req.n;
  assign stage_req.offset = req.offset;
  assign stage_req.track  = req.stage_track;
  assign stage_req.pass_offset = req.pass_offset;
  assign stage_req.rdata  = ram_rdata[req.stage_bank];
  assign stage_req.plan   = req.plan;

  tbx_stage #(
      .CFG  (CFG),
      .req_t(stage_req_t),
      .rsp_t(stage_rsp_t)
  ) u_stage (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (stage_req),
      .rsp  (stage_rsp)
  );

  // Answer the register file
  assign rsp.clear_busy  = clear_busy;
  assign rsp.bank_busy   = bank_busy;
  assign rsp.read_idle   = (table_state == TABLE_IDLE);
  assign rsp.read_done   = (table_state == TABLE_DONE);
  assign rsp.read_entry  = read_entry;
  assign rsp.stage_busy  = stage_rsp.busy;
  assign rsp.stage_ready = stage_rsp.ready;
  assign rsp.stage_wr    = stage_rsp.stage_wr;
  assign rsp.pass_read   = stage_rsp.pass_read;
  assign rsp.pass_tone   = stage_rsp.pass_tone;

`ifndef SYNTHESIS
  // Keep the reset off the sampled signals
  logic checks_off;
  assign checks_off = !rst_n;

  // Table ownership
  a_host_bank_free :
  assert property (@(posedge clk) disable iff (checks_off)
      req.host_en |-> !bank_busy[req.table_bank])
  else $error("tbx_table: host access to a busy bank");

  a_host_write_shadow :
  assert property (@(posedge clk) disable iff (checks_off)
      (req.host_en && req.host_we) |-> (req.table_bank != req.active_bank && !req.pending_swap))
  else $error("tbx_table: host write outside the shadow bank");

  a_stage_after_clear :
  assert property (@(posedge clk) disable iff (checks_off) stage_rsp.read |-> !clear_busy)
  else $error("tbx_table: staging read during the clear pass");
`endif

endmodule
