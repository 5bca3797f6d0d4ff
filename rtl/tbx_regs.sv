// Registers and tone table

module tbx_regs
  import tbx_pkg::*;
#(
    parameter cfg_t CFG   = CFG_PRODUCT,
    parameter type  req_t = apb_req_t,
    parameter type  rsp_t = apb_rsp_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // pprot is ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  req_t                           apb_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output rsp_t                           apb_rsp,
    output time_req_t                      time_req,
    input  time_rsp_t                      time_rsp,
    output stage_wr_t                      stage_wr,
    output tone_cfg_t                      tone_cfg,
    output logic       [HEADROOM_BITS-1:0] headroom,
    output fe_cfg_t                        fe_cfg,
    input  fe_status_t                     fe_status,
    input  events_t                        events,
    output mon_cfg_t                       mon_cfg,
    input  mon_events_t                    mon_events,
    output pps_cfg_t                       pps_cfg,
    input  pps_status_t                    pps_status
);

  localparam int unsigned TONES = CFG.tones;
  localparam int unsigned TONE_BITS = $clog2(TONES);
  localparam int unsigned BANKS = 2;
  localparam int unsigned ENTRY_BITS = 2 * PHASE_BITS + AMP_BITS + 1;
  localparam int unsigned COUNTERS = 7;
  localparam logic [TONE_BITS-1:0] LAST_TONE = TONE_BITS'(TONES - 1);

  // Register offsets
  localparam logic [APB_ADDR_BITS-1:0] ADDR_ID = 16'h0000;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_CONFIG = 16'h0004;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_CONTROL = 16'h0008;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_STATUS = 16'h000C;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_ERROR = 16'h0010;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_N_NEXT = 16'h0014;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_N_ACTIVE = 16'h0018;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_N_PENDING = 16'h001C;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_COMMIT = 16'h0020;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_EPOCH = 16'h0024;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_DELAY = 16'h0028;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_HEADROOM = 16'h002C;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_FE_CONTROL = 16'h0030;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_IQ_GAIN = 16'h0034;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_IQ_PHASE = 16'h0038;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_DC_RE = 16'h003C;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_DC_IM = 16'h0040;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_COUNT_LO = 16'h0044;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_COUNT_HI = 16'h0048;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_COUNTERS = 16'h0080;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_TABLE = 16'h8000;

  // Register values
  localparam logic [APB_DATA_BITS-1:0] BLOCK_ID = 32'h5442_4D58;
  localparam logic [DELAY_BITS-1:0] DELAY_INIT = DELAY_BITS'(DELAY_RESET);
  localparam logic [HEADROOM_BITS-1:0] HEADROOM_INIT = HEADROOM_BITS'(4);
  localparam logic signed [15:0] IQ_GAIN_INIT = 16'sd16384;

  // Fields
  localparam int unsigned CONTROL_START = 0;
  localparam int unsigned CONTROL_STOP = 1;
  localparam int unsigned COMMIT_SWAP = 0;
  localparam int unsigned COMMIT_NEW_N = 1;
  localparam int unsigned FE_DC_ENABLE = 4;
  localparam int unsigned FE_DC_FREEZE = 5;
  localparam int unsigned FE_DC_SHIFT_LSB = 8;
  localparam int unsigned FE_IQ_ENABLE = 12;
  localparam logic [1:0] INPUT_RESERVED = 2'd3;
  localparam int unsigned WORD1_ENABLE = 4;

  // Table addresses
  localparam int unsigned TABLE_BANK_BIT = 13;
  localparam int unsigned TABLE_TONE_LSB = 3;
  localparam int unsigned TABLE_WORD_BIT = 2;
  localparam int unsigned TABLE_TONE_FIELD = TABLE_BANK_BIT - TABLE_TONE_LSB;

  // Unit register pages
  localparam logic [APB_ADDR_BITS-1:0] ADDR_PAGES = 16'h0100;
  localparam int unsigned PAGE_MON = 0;
  localparam int unsigned PAGE_PPS = 1;

  typedef enum logic [1:0] {
    TABLE_IDLE,
    TABLE_WAIT,
    TABLE_DONE
  } table_state_e;

  // Staging pass interface
  typedef struct packed {
    logic                   start;
    logic                   hold;
    logic                   landed;
    logic [WINDOW_BITS-1:0] n;
    logic [ENTRY_BITS-1:0]  rdata;
  } stage_req_t;

  typedef struct packed {
    logic                 read;
    logic [TONE_BITS-1:0] addr;
    logic                 busy;
    logic                 ready;
    stage_wr_t            stage_wr;
  } stage_rsp_t;

  // APB request fields
  logic                             access;
  logic                             complete;
  logic         [APB_ADDR_BITS-1:0] address;
  logic         [APB_DATA_BITS-1:0] wdata;
  logic                             strobe_full;
  logic                             register_hit;
  logic                             table_region;
  logic                             table_hit;
  logic                             table_bank;
  logic         [    TONE_BITS-1:0] table_tone;
  logic                             table_word;
  logic         [              2:0] counter_index;
  logic                             counter_hit;
  logic         [             31:0] counter_value;
  logic                             page_region;
  page_req_t                        mon_page_req;
  page_rsp_t                        mon_page_rsp;
  page_req_t                        pps_page_req;
  page_rsp_t                        pps_page_rsp;

  // Response
  logic                             ready;
  logic         [APB_DATA_BITS-1:0] rdata;
  logic         [       ERROR_BITS-1:0] fail;

  // Accepted writes
  logic                             write_n_next;
  logic                             write_commit;
  logic                             write_start;
  logic                             write_stop;
  logic                             write_error;
  logic                             write_delay;
  logic                             write_headroom;
  logic                             write_fe_control;
  logic                             write_iq_gain;
  logic                             write_iq_phase;
  logic                             write_counter;
  logic                             write_word0;
  logic                             read_count_low;

  // Register state
  logic         [       ERROR_BITS-1:0] error_bits;
  logic         [  WINDOW_BITS-1:0] n_next;
  logic         [  WINDOW_BITS-1:0] n_pending;
  logic                             pending;
  logic                             pending_swap;
  logic                             pending_new_n;
  logic                             active_bank;
  logic                             stage_bank;
  logic         [   DELAY_BITS-1:0] delay;
  logic                             delay_wr;
  logic         [HEADROOM_BITS-1:0] headroom_shift;
  logic         [              1:0] input_sel;
  logic                             dc_enable;
  logic                             dc_freeze;
  logic         [              3:0] dc_shift;
  logic                             iq_enable;
  logic signed  [             15:0] iq_gain;
  logic signed  [             15:0] iq_phase;
  logic         [             31:0] count_high;
  logic         [             31:0] counter          [COUNTERS];
  logic         [     COUNTERS-1:0] event_bits;
  logic         [APB_DATA_BITS-1:0] status;

  // Tone table
  logic                             clear_busy;
  logic         [    TONE_BITS-1:0] clear_tone;
  logic         [APB_DATA_BITS-1:0] word0;
  table_state_e                     table_state;
  logic                             read_bank;
  logic         [   ENTRY_BITS-1:0] read_entry;
  logic                             host_en;
  logic                             host_we;
  logic         [   ENTRY_BITS-1:0] host_entry;
  logic         [        BANKS-1:0] bank_busy;
  logic         [        BANKS-1:0] ram_en;
  logic         [        BANKS-1:0] ram_we;
  logic         [    TONE_BITS-1:0] ram_addr         [   BANKS];
  logic         [   ENTRY_BITS-1:0] ram_wdata        [   BANKS];
  logic         [   ENTRY_BITS-1:0] ram_rdata        [   BANKS];
  stage_req_t                       stage_req;
  stage_rsp_t                       stage_rsp;

  // Decode the access
  assign access = apb_req.psel && apb_req.penable;
  assign address = apb_req.paddr;
  assign wdata = apb_req.pwdata;
  assign strobe_full = (apb_req.pstrb == 4'hF);
  assign register_hit = (address[APB_ADDR_BITS-1:8] == '0) && (address[1:0] == 2'b00);
  assign table_bank = address[TABLE_BANK_BIT];
  assign table_tone = address[TABLE_TONE_LSB+:TONE_BITS];
  assign table_word = address[TABLE_WORD_BIT];
  assign counter_index = address[4:2];
  assign counter_hit = (address[7:5] == ADDR_COUNTERS[7:5]) && (counter_index < 3'(COUNTERS));

  assign page_region = (address[APB_ADDR_BITS-1:8] == ADDR_PAGES[APB_ADDR_BITS-1:8]);

  assign table_region = (address[APB_ADDR_BITS-1:TABLE_BANK_BIT+1]
      == ADDR_TABLE[APB_ADDR_BITS-1:TABLE_BANK_BIT+1]);

  if (TONE_BITS < TABLE_TONE_FIELD) begin : g_table_small
    assign table_hit = table_region && (address[1:0] == 2'b00)
        && (address[TABLE_BANK_BIT-1:TABLE_TONE_LSB+TONE_BITS] == '0);
  end else begin : g_table_full
    assign table_hit = table_region && (address[1:0] == 2'b00);
  end

  assign status = {
    23'd0,
    pending_new_n,
    pending_swap,
    active_bank,
    clear_busy,
    stage_rsp.busy,
    pending,
    time_rsp.start_allowed,
    time_rsp.state
  };

  // Select the counter to read
  always_comb begin
    counter_value = '0;
    for (int index = 0; index < COUNTERS; index++) begin
      if (counter_index == 3'(index)) begin
        counter_value = counter[index];
      end
    end
  end

  // Answer the access
  always_comb begin
    ready            = 1'b1;
    rdata            = '0;
    fail             = '0;
    write_n_next     = 1'b0;
    write_commit     = 1'b0;
    write_start      = 1'b0;
    write_stop       = 1'b0;
    write_error      = 1'b0;
    write_delay      = 1'b0;
    write_headroom   = 1'b0;
    write_fe_control = 1'b0;
    write_iq_gain    = 1'b0;
    write_iq_phase   = 1'b0;
    write_counter    = 1'b0;
    write_word0      = 1'b0;
    read_count_low   = 1'b0;
    host_en          = 1'b0;
    host_we          = 1'b0;

    if (apb_req.pwrite && !strobe_full) begin
      fail[ERR_ADDRESS] = 1'b1;
    end else if (register_hit && apb_req.pwrite) begin
      unique case (address[7:0])
        ADDR_CONTROL[7:0]: begin
          if (wdata[CONTROL_START] && wdata[CONTROL_STOP]) begin
            fail[ERR_VALUE] = 1'b1;
          end else if (wdata[CONTROL_START] && !time_rsp.start_allowed) begin
            fail[ERR_START] = 1'b1;
          end else begin
            write_start = wdata[CONTROL_START];
            write_stop  = wdata[CONTROL_STOP];
          end
        end
        ADDR_ERROR[7:0]: write_error = 1'b1;
        ADDR_N_NEXT[7:0]: begin
          if (wdata < APB_DATA_BITS'(N_MIN) || wdata > APB_DATA_BITS'(N_MAX) || wdata[0]) begin
            fail[ERR_N_ILLEGAL] = 1'b1;
          end else begin
            write_n_next = 1'b1;
          end
        end
        ADDR_COMMIT[7:0]: begin
          if (!wdata[COMMIT_SWAP] && !wdata[COMMIT_NEW_N]) begin
            fail[ERR_VALUE] = 1'b1;
          end else if (pending) begin
            fail[ERR_COMMIT] = 1'b1;
          end else begin
            write_commit = 1'b1;
          end
        end
        ADDR_DELAY[7:0]: begin
          if (wdata < APB_DATA_BITS'(DELAY_MIN) || wdata > APB_DATA_BITS'(DELAY_MAX)
              || time_rsp.state != SEQ_IDLE) begin
            fail[ERR_DELAY] = 1'b1;
          end else begin
            write_delay = 1'b1;
          end
        end
        ADDR_HEADROOM[7:0]: write_headroom = 1'b1;
        ADDR_FE_CONTROL[7:0]: begin
          if (wdata[1:0] == INPUT_RESERVED) begin
            fail[ERR_VALUE] = 1'b1;
          end else begin
            write_fe_control = 1'b1;
          end
        end
        ADDR_IQ_GAIN[7:0]: write_iq_gain = 1'b1;
        ADDR_IQ_PHASE[7:0]: write_iq_phase = 1'b1;
        default: begin
          write_counter = counter_hit;
          fail[ERR_ADDRESS] = !counter_hit;
        end
      endcase
    end else if (register_hit) begin
      unique case (address[7:0])
        ADDR_ID[7:0]: rdata = BLOCK_ID;
        ADDR_CONFIG[7:0]: rdata = {8'(CFG.taps), 8'(CHANNELS), 16'(TONES)};
        ADDR_CONTROL[7:0], ADDR_COMMIT[7:0]: rdata = '0;
        ADDR_STATUS[7:0]: rdata = status;
        ADDR_ERROR[7:0]: rdata = APB_DATA_BITS'(error_bits);
        ADDR_N_NEXT[7:0]: rdata = APB_DATA_BITS'(n_next);
        ADDR_N_ACTIVE[7:0]: rdata = APB_DATA_BITS'(time_rsp.n_active);
        ADDR_N_PENDING[7:0]: rdata = APB_DATA_BITS'(n_pending);
        ADDR_EPOCH[7:0]: rdata = time_rsp.epoch;
        ADDR_DELAY[7:0]: rdata = APB_DATA_BITS'(delay);
        ADDR_HEADROOM[7:0]: rdata = APB_DATA_BITS'(headroom_shift);
        ADDR_FE_CONTROL[7:0]: begin
          rdata[1:0] = input_sel;
          rdata[FE_DC_ENABLE] = dc_enable;
          rdata[FE_DC_FREEZE] = dc_freeze;
          rdata[FE_DC_SHIFT_LSB+:4] = dc_shift;
          rdata[FE_IQ_ENABLE] = iq_enable;
        end
        ADDR_IQ_GAIN[7:0]: rdata = APB_DATA_BITS'(unsigned'(iq_gain));
        ADDR_IQ_PHASE[7:0]: rdata = APB_DATA_BITS'(unsigned'(iq_phase));
        ADDR_DC_RE[7:0]: rdata = fe_status.dc_re;
        ADDR_DC_IM[7:0]: rdata = fe_status.dc_im;
        ADDR_COUNT_LO[7:0]: begin
          rdata = time_rsp.count[31:0];
          read_count_low = 1'b1;
        end
        ADDR_COUNT_HI[7:0]: rdata = count_high;
        default: begin
          rdata = counter_value;
          fail[ERR_ADDRESS] = !counter_hit;
        end
      endcase
    end else if (page_region) begin
      if (address[PAGE_OFFSET_BITS] == 1'(PAGE_MON)) begin
        rdata = mon_page_rsp.rdata;
        fail  = mon_page_rsp.fail;
      end else begin
        rdata = pps_page_rsp.rdata;
        fail  = pps_page_rsp.fail;
      end
    end else if (table_hit && apb_req.pwrite) begin
      if (table_bank == active_bank || pending_swap) begin
        fail[ERR_TABLE] = 1'b1;
      end else if (!table_word) begin
        write_word0 = 1'b1;
      end else begin
        ready   = !bank_busy[table_bank];
        host_en = access && ready;
        host_we = 1'b1;
      end
    end else if (table_hit) begin
      ready   = (table_state == TABLE_DONE);
      host_en = access && (table_state == TABLE_IDLE) && !bank_busy[table_bank];
      if (table_word) begin
        rdata[AMP_BITS-1:0] = read_entry[2*PHASE_BITS+:AMP_BITS];
        rdata[WORD1_ENABLE] = read_entry[ENTRY_BITS-1];
      end else begin
        rdata = read_entry[APB_DATA_BITS-1:0];
      end
    end else begin
      fail[ERR_ADDRESS] = 1'b1;
    end
  end

  // Hold pready low through the synchronized reset
  // Every flop is in reset then anyway, so only the port needs the gate.
  assign complete = access && ready;

  assign apb_rsp.pready = complete && rst_n;
  assign apb_rsp.pslverr = complete && rst_n && (fail != '0);
  assign apb_rsp.prdata = (complete && rst_n && !apb_req.pwrite && fail == '0) ? rdata : '0;

  // Update the error bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_bits <= '0;
    end else if (complete) begin
      if (write_error) begin
        error_bits <= error_bits & ~wdata[ERROR_BITS-1:0];
      end else begin
        error_bits <= error_bits | fail;
      end
    end
  end

  // Write the control registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n_next         <= WINDOW_BITS'(N_RESET);
      delay          <= DELAY_INIT;
      delay_wr       <= 1'b0;
      headroom_shift <= HEADROOM_INIT;
      input_sel      <= INPUT_ADC;
      dc_enable      <= 1'b0;
      dc_freeze      <= 1'b0;
      dc_shift       <= '0;
      iq_enable      <= 1'b0;
      iq_gain        <= IQ_GAIN_INIT;
      iq_phase       <= '0;
      count_high     <= '0;
      word0          <= '0;
    end else begin
      delay_wr <= complete && write_delay;
      if (complete) begin
        if (write_n_next) begin
          n_next <= wdata[WINDOW_BITS-1:0];
        end
        if (write_delay) begin
          delay <= wdata[DELAY_BITS-1:0];
        end
        if (write_headroom) begin
          headroom_shift <= wdata[HEADROOM_BITS-1:0];
        end
        if (write_fe_control) begin
          input_sel <= wdata[1:0];
          dc_enable <= wdata[FE_DC_ENABLE];
          dc_freeze <= wdata[FE_DC_FREEZE];
          dc_shift  <= wdata[FE_DC_SHIFT_LSB+:4];
          iq_enable <= wdata[FE_IQ_ENABLE];
        end
        if (write_iq_gain) begin
          iq_gain <= wdata[15:0];
        end
        if (write_iq_phase) begin
          iq_phase <= wdata[15:0];
        end
        if (read_count_low) begin
          count_high <= time_rsp.count[63:32];
        end
        if (write_word0) begin
          word0 <= wdata;
        end
      end
    end
  end

  // Commit a change and land it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n_pending     <= WINDOW_BITS'(N_RESET);
      pending       <= 1'b0;
      pending_swap  <= 1'b0;
      pending_new_n <= 1'b0;
      active_bank   <= 1'b0;
      stage_bank    <= 1'b0;
    end else if (complete && write_commit) begin
      pending       <= 1'b1;
      pending_swap  <= wdata[COMMIT_SWAP];
      pending_new_n <= wdata[COMMIT_NEW_N];
      stage_bank    <= active_bank ^ wdata[COMMIT_SWAP];
      n_pending     <= wdata[COMMIT_NEW_N] ? n_next : time_rsp.n_active;
    end else if (time_rsp.landed) begin
      pending       <= 1'b0;
      pending_swap  <= 1'b0;
      pending_new_n <= 1'b0;
      active_bank   <= active_bank ^ pending_swap;
    end
  end

  // Count events
  // A clearing write and an event in the same cycle leave the count at one.
  assign event_bits = {
    events.saturated,
    events.frame,
    events.win_abort,
    events.drop,
    events.overrange,
    events.synth_clip,
    events.csum_clip
  };

  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter[index] <= '0;
      end else if (complete && write_counter && counter_index == 3'(index)) begin
        counter[index] <= 32'(event_bits[index]);
      end else if (event_bits[index] && counter[index] != '1) begin
        counter[index] <= counter[index] + 1'b1;
      end
    end
  end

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
          if (host_en && !host_we) begin
            table_state <= TABLE_WAIT;
            read_bank   <= table_bank;
          end
        end
        TABLE_WAIT: table_state <= TABLE_DONE;
        default: begin
          if (complete) begin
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
  assign host_entry = {wdata[WORD1_ENABLE], wdata[AMP_BITS-1:0], word0};

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic stage_here;
    logic host_here;

    assign stage_here = stage_rsp.read && (stage_bank == 1'(bank));
    assign host_here = host_en && (table_bank == 1'(bank));
    assign bank_busy[bank] = clear_busy || stage_here;
    assign ram_en[bank] = clear_busy || stage_here || host_here;
    assign ram_we[bank] = clear_busy || (host_here && host_we);

    always_comb begin
      if (clear_busy) begin
        ram_addr[bank]  = clear_tone;
        ram_wdata[bank] = '0;
      end else if (stage_here) begin
        ram_addr[bank]  = stage_rsp.addr;
        ram_wdata[bank] = host_entry;
      end else begin
        ram_addr[bank]  = table_tone;
        ram_wdata[bank] = host_entry;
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

  // Unit register pages
  // A page sees the access only when the strobes are full, so it never writes on a rejected one.
  always_comb begin
    mon_page_req        = '0;
    mon_page_req.write  = apb_req.pwrite;
    mon_page_req.offset = address[PAGE_OFFSET_BITS-1:0];
    mon_page_req.wdata  = wdata;
    pps_page_req        = mon_page_req;
    mon_page_req.access = access && page_region && (strobe_full || !apb_req.pwrite)
        && address[PAGE_OFFSET_BITS] == 1'(PAGE_MON);
    pps_page_req.access = access && page_region && (strobe_full || !apb_req.pwrite)
        && address[PAGE_OFFSET_BITS] == 1'(PAGE_PPS);
  end

  tbx_mon_regs #(
      .req_t(page_req_t),
      .rsp_t(page_rsp_t)
  ) u_mon_regs (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (mon_page_req),
      .rsp       (mon_page_rsp),
      .mon_cfg   (mon_cfg),
      .mon_events(mon_events)
  );

  tbx_pps_regs #(
      .req_t(page_req_t),
      .rsp_t(page_rsp_t)
  ) u_pps_regs (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (pps_page_req),
      .rsp       (pps_page_rsp),
      .time_rsp  (time_rsp),
      .pps_cfg   (pps_cfg),
      .pps_status(pps_status)
  );

  // Staging pass
  assign stage_req.start  = complete && write_commit;
  assign stage_req.hold   = clear_busy;
  assign stage_req.landed = time_rsp.landed;
  assign stage_req.n      = n_pending;
  assign stage_req.rdata  = ram_rdata[stage_bank];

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

  // Outputs to the other units
  assign time_req.start        = complete && write_start;
  assign time_req.stop         = complete && write_stop;
  assign time_req.change_ready = stage_rsp.ready;
  assign time_req.change_new_n = pending_new_n;
  assign time_req.n_pending    = n_pending;
  assign time_req.sweep_pending = '0;
  assign time_req.settings_ready = 1'b0;
  assign time_req.delay        = delay;

  assign stage_wr              = stage_rsp.stage_wr;
  assign tone_cfg.n_pending    = n_pending;
  assign tone_cfg.delay        = delay;
  assign tone_cfg.delay_wr     = delay_wr;
  assign headroom              = headroom_shift;

  assign fe_cfg.input_sel      = input_sel_e'(input_sel);
  assign fe_cfg.dc_enable      = dc_enable;
  assign fe_cfg.dc_freeze      = dc_freeze;
  assign fe_cfg.dc_shift       = dc_shift;
  assign fe_cfg.iq_enable      = iq_enable;
  assign fe_cfg.iq_gain        = iq_gain;
  assign fe_cfg.iq_phase       = iq_phase;

`ifndef SYNTHESIS
  // Keep the reset off the sampled signals
  logic checks_off;
  assign checks_off = !rst_n;

  // APB handshake
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (checks_off) complete |-> access)
  else $error("tbx_regs: pready outside an access phase");

  a_error_completes :
  assert property (@(posedge clk) disable iff (checks_off) (access && fail != '0) |-> ready)
  else $error("tbx_regs: rejected access waited");

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (checks_off) access |-> $past(
      apb_req.psel && (!apb_req.penable || !complete || checks_off)
  ))
  else $error("tbx_regs: access phase without setup phase");

  a_request_held :
  assert property (@(posedge clk) disable iff (checks_off)
      (access && !ready) |=>
      (access && $stable(
      apb_req.paddr
  ) && $stable(
      apb_req.pwrite
  ) && $stable(
      apb_req.pwdata
  )))
  else $error("tbx_regs: request changed during a wait state");

  a_register_no_wait :
  assert property (@(posedge clk) disable iff (checks_off) (access && register_hit) |-> ready)
  else $error("tbx_regs: register access waited");

  // Table ownership
  a_host_bank_free :
  assert property (@(posedge clk) disable iff (checks_off) host_en |-> !bank_busy[table_bank])
  else $error("tbx_regs: host access to a busy bank");

  a_host_write_shadow :
  assert property (@(posedge clk) disable iff (checks_off)
      (host_en && host_we) |-> (table_bank != active_bank && !pending_swap))
  else $error("tbx_regs: host write outside the shadow bank");

  a_stage_after_clear :
  assert property (@(posedge clk) disable iff (checks_off) stage_rsp.read |-> !clear_busy)
  else $error("tbx_regs: staging read during the clear pass");

  // Changes
  a_ready_while_pending :
  assert property (@(posedge clk) disable iff (checks_off) stage_rsp.ready |-> pending)
  else $error("tbx_regs: change ready without a pending change");

  a_landed_when_ready :
  assert property (@(posedge clk) disable iff (checks_off) time_rsp.landed |-> stage_rsp.ready)
  else $error("tbx_regs: landing before staging completed");

  a_pending_n_legal :
  assert property (@(posedge clk) disable iff (checks_off)
      n_pending >= WINDOW_BITS'(N_MIN) && !n_pending[0])
  else $error("tbx_regs: illegal pending window length");
`endif

endmodule
