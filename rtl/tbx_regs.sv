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
  localparam logic [APB_ADDR_BITS-1:0] ADDR_SWEEP_STEP = 16'h00C0;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_SWEEP_K = 16'h00C4;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_SWEEP_COUNT = 16'h00C8;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_SWEEP_END = 16'h00CC;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_SWEEP_CONTROL = 16'h00D0;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_SWEEP_STATUS = 16'h00D4;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_TABLE = 16'h8000;

  // Register values
  localparam logic [APB_DATA_BITS-1:0] BLOCK_ID = 32'h5442_4D58;
  localparam logic [DELAY_BITS-1:0] DELAY_INIT = DELAY_BITS'(DELAY_RESET);
  localparam logic [APB_DATA_BITS-1:0] SWEEP_LIMIT = APB_DATA_BITS'((1 << SWEEP_BITS) - 1);

  // Fields
  localparam int unsigned CONTROL_START = 0;
  localparam int unsigned CONTROL_STOP = 1;
  localparam int unsigned COMMIT_SWAP = 0;
  localparam int unsigned COMMIT_NEW_N = 1;
  localparam int unsigned SWEEP_GO = 0;
  localparam int unsigned SWEEP_STOP = 1;
  localparam int unsigned SWEEP_RUNNING = 16;
  localparam int unsigned SWEEP_LATE = 17;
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

  // Tone table interface
  typedef struct packed {
    logic                   complete;
    logic                   host_en;
    logic                   host_we;
    logic                   table_bank;
    logic [TONE_BITS-1:0]   table_tone;
    logic [ENTRY_BITS-1:0]  host_entry;
    logic                   active_bank;
    logic                   pending_swap;
    logic                   stage_bank;
    logic                   stage_start;
    logic                   stage_cancel;
    logic                   landed;
    logic [WINDOW_BITS-1:0] n;
    logic [WINDOW_BITS-1:0] offset;
    logic                   stage_track;
    logic signed [TRACK_OFFSET_BITS-1:0] pass_offset;
  } table_req_t;

  typedef struct packed {
    logic                  clear_busy;
    logic [BANKS-1:0]      bank_busy;
    logic                  read_idle;
    logic                  read_done;
    logic [ENTRY_BITS-1:0] read_entry;
    logic                  stage_busy;
    logic                  stage_ready;
    stage_wr_t             stage_wr;
    logic                  pass_read;
    logic [TONE_INDEX_BITS-1:0] pass_tone;
  } table_rsp_t;

  // APB request fields
  logic                             psel_q;
  logic                             penable_q;
  logic                             pready_q;
  logic                             access;
  logic                             complete;
  logic         [APB_ADDR_BITS-1:0] address;
  logic                             write;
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
  logic         [     COUNTERS-1:0] counter_events;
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
  logic                             write_sweep_step;
  logic                             write_sweep_k;
  logic                             write_step_count;
  logic                             write_sweep_end;
  logic                             write_sweep_go;
  logic                             write_sweep_stop;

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
  fe_cfg_t                          fe_written;
  logic         [   SWEEP_BITS-1:0] sweep_step;
  logic         [   SWEEP_BITS-1:0] sweep_k;
  logic         [   SWEEP_BITS-1:0] sweep_count;
  logic                             sweep_return;
  logic                             sweep_owned;
  logic         [             31:0] count_high;
  logic         [APB_DATA_BITS-1:0] status;

  // Tone table
  logic         [APB_DATA_BITS-1:0] word0;
  logic                             host_en;
  logic                             host_we;
  table_req_t                       table_req;
  table_rsp_t                       table_rsp;
  sweep_req_t                       sweep_req;
  sweep_rsp_t                       sweep_rsp;

  settings_req_t                    settings_req;
  settings_rsp_t                    settings_rsp;

  // Follow the bus phase in flops
  // A cycle is an access phase when psel was set in the cycle before and that cycle completed no
  // transfer, so no APB input reaches a register or a port of the unit in the same cycle. The
  // bus flops load in reset too, because an access that waits through reset completes in the
  // first cycle after it.
  always_ff @(posedge clk) begin
    psel_q    <= apb_req.psel;
    penable_q <= apb_req.penable;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q <= 1'b0;
    end else begin
      pready_q <= apb_rsp.pready;
    end
  end

  assign access = psel_q && !(penable_q && pready_q);

  // Capture the request outside the access phase
  // APB4 holds it from the setup phase until pready, so the access is decoded from these flops.
  always_ff @(posedge clk) begin
    if (!access) begin
      address     <= apb_req.paddr;
      write       <= apb_req.pwrite;
      wdata       <= apb_req.pwdata;
      strobe_full <= (apb_req.pstrb == 4'hF);
    end
  end

  // Decode the access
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
    21'd0,
    sweep_rsp.running,
    settings_rsp.pending,
    pending_new_n,
    pending_swap,
    active_bank,
    table_rsp.clear_busy,
    table_rsp.stage_busy,
    pending,
    time_rsp.start_allowed,
    time_rsp.state
  };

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
    write_sweep_step = 1'b0;
    write_sweep_k    = 1'b0;
    write_step_count = 1'b0;
    write_sweep_end  = 1'b0;
    write_sweep_go   = 1'b0;
    write_sweep_stop = 1'b0;
    host_en          = 1'b0;
    host_we          = 1'b0;

    if (write && !strobe_full) begin
      fail[ERR_ADDRESS] = 1'b1;
    end else if (register_hit && write) begin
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
          end else if (sweep_rsp.running) begin
            fail[ERR_SWEEP] = 1'b1;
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
        ADDR_SWEEP_STEP[7:0]: write_sweep_step = 1'b1;
        ADDR_SWEEP_K[7:0], ADDR_SWEEP_COUNT[7:0]: begin
          if (wdata == '0 || wdata > SWEEP_LIMIT) begin
            fail[ERR_VALUE] = 1'b1;
          end else begin
            write_sweep_k    = (address[7:0] == ADDR_SWEEP_K[7:0]);
            write_step_count = (address[7:0] == ADDR_SWEEP_COUNT[7:0]);
          end
        end
        ADDR_SWEEP_END[7:0]: write_sweep_end = 1'b1;
        ADDR_SWEEP_CONTROL[7:0]: begin
          if (wdata[SWEEP_GO] && wdata[SWEEP_STOP]) begin
            fail[ERR_VALUE] = 1'b1;
          end else if (wdata[SWEEP_GO]
              && (sweep_rsp.running || pending || time_rsp.state != SEQ_RUNNING)) begin
            fail[ERR_SWEEP] = 1'b1;
          end else begin
            write_sweep_go   = wdata[SWEEP_GO];
            write_sweep_stop = wdata[SWEEP_STOP];
          end
        end
        default: begin
          write_counter = counter_hit;
          fail[ERR_ADDRESS] = !counter_hit;
        end
      endcase
    end else if (register_hit) begin
      unique case (address[7:0])
        ADDR_ID[7:0]: rdata = BLOCK_ID;
        ADDR_CONFIG[7:0]: rdata = {8'(CFG.taps), 8'(CHANNELS), 16'(TONES)};
        ADDR_CONTROL[7:0], ADDR_COMMIT[7:0], ADDR_SWEEP_CONTROL[7:0]: rdata = '0;
        ADDR_STATUS[7:0]: rdata = status;
        ADDR_ERROR[7:0]: rdata = APB_DATA_BITS'(error_bits);
        ADDR_N_NEXT[7:0]: rdata = APB_DATA_BITS'(n_next);
        ADDR_N_ACTIVE[7:0]: rdata = APB_DATA_BITS'(time_rsp.n_active);
        ADDR_N_PENDING[7:0]: rdata = APB_DATA_BITS'(n_pending);
        ADDR_EPOCH[7:0]: rdata = time_rsp.epoch;
        ADDR_DELAY[7:0]: rdata = APB_DATA_BITS'(delay);
        ADDR_HEADROOM[7:0]: rdata = APB_DATA_BITS'(headroom_shift);
        ADDR_FE_CONTROL[7:0]: begin
          rdata[1:0] = fe_written.input_sel;
          rdata[FE_DC_ENABLE] = fe_written.dc_enable;
          rdata[FE_DC_FREEZE] = fe_written.dc_freeze;
          rdata[FE_DC_SHIFT_LSB+:4] = fe_written.dc_shift;
          rdata[FE_IQ_ENABLE] = fe_written.iq_enable;
        end
        ADDR_IQ_GAIN[7:0]: rdata = APB_DATA_BITS'(unsigned'(fe_written.iq_gain));
        ADDR_IQ_PHASE[7:0]: rdata = APB_DATA_BITS'(unsigned'(fe_written.iq_phase));
        ADDR_DC_RE[7:0]: rdata = fe_status.dc_re;
        ADDR_DC_IM[7:0]: rdata = fe_status.dc_im;
        ADDR_COUNT_LO[7:0]: begin
          rdata = time_rsp.count[31:0];
          read_count_low = 1'b1;
        end
        ADDR_COUNT_HI[7:0]: rdata = count_high;
        ADDR_SWEEP_STEP[7:0]: rdata = APB_DATA_BITS'(sweep_step);
        ADDR_SWEEP_K[7:0]: rdata = APB_DATA_BITS'(sweep_k);
        ADDR_SWEEP_COUNT[7:0]: rdata = APB_DATA_BITS'(sweep_count);
        ADDR_SWEEP_END[7:0]: rdata = APB_DATA_BITS'(sweep_return);
        ADDR_SWEEP_STATUS[7:0]: begin
          rdata[SWEEP_BITS-1:0] = time_rsp.sweep_active;
          rdata[SWEEP_RUNNING]  = sweep_rsp.running;
          rdata[SWEEP_LATE]     = sweep_rsp.late;
        end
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
    end else if (table_hit && write) begin
      if (table_bank == active_bank || pending_swap) begin
        fail[ERR_TABLE] = 1'b1;
      end else if (!table_word) begin
        write_word0 = 1'b1;
      end else begin
        ready   = !table_rsp.bank_busy[table_bank];
        host_en = access && ready;
        host_we = 1'b1;
      end
    end else if (table_hit) begin
      ready   = table_rsp.read_done;
      host_en = access && table_rsp.read_idle && !table_rsp.bank_busy[table_bank];
      if (table_word) begin
        rdata[AMP_BITS-1:0] = table_rsp.read_entry[2*PHASE_BITS+:AMP_BITS];
        rdata[WORD1_ENABLE] = table_rsp.read_entry[ENTRY_BITS-1];
      end else begin
        rdata = table_rsp.read_entry[APB_DATA_BITS-1:0];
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
  assign apb_rsp.prdata = (complete && rst_n && !write && fail == '0) ? rdata : '0;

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
      count_high     <= '0;
      word0          <= '0;
      sweep_step     <= '0;
      sweep_k        <= SWEEP_BITS'(1);
      sweep_count    <= SWEEP_BITS'(1);
      sweep_return   <= 1'b0;
    end else begin
      delay_wr <= complete && write_delay;
      if (complete) begin
        if (write_n_next) begin
          n_next <= wdata[WINDOW_BITS-1:0];
        end
        if (write_delay) begin
          delay <= wdata[DELAY_BITS-1:0];
        end
        if (write_sweep_step) begin
          sweep_step <= wdata[SWEEP_BITS-1:0];
        end
        if (write_sweep_k) begin
          sweep_k <= wdata[SWEEP_BITS-1:0];
        end
        if (write_step_count) begin
          sweep_count <= wdata[SWEEP_BITS-1:0];
        end
        if (write_sweep_end) begin
          sweep_return <= wdata[0];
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
      sweep_owned   <= 1'b0;
    end else if (complete && write_commit) begin
      pending       <= 1'b1;
      pending_swap  <= wdata[COMMIT_SWAP];
      pending_new_n <= wdata[COMMIT_NEW_N];
      stage_bank    <= active_bank ^ wdata[COMMIT_SWAP];
      n_pending     <= wdata[COMMIT_NEW_N] ? n_next : time_rsp.n_active;
      sweep_owned   <= 1'b0;
    end else if (sweep_rsp.pass) begin
      pending       <= 1'b1;
      pending_swap  <= 1'b0;
      pending_new_n <= 1'b0;
      stage_bank    <= active_bank;
      n_pending     <= time_rsp.n_active;
      sweep_owned   <= 1'b1;
    end else if (sweep_rsp.cancel) begin
      pending       <= 1'b0;
      pending_swap  <= 1'b0;
      pending_new_n <= 1'b0;
    end else if (time_rsp.landed) begin
      pending       <= 1'b0;
      pending_swap  <= 1'b0;
      pending_new_n <= 1'b0;
      active_bank   <= active_bank ^ pending_swap;
    end
  end

  // Settings held while windows run
  assign settings_req.write_headroom     = complete && write_headroom;
  assign settings_req.write_control      = complete && write_fe_control;
  assign settings_req.write_gain         = complete && write_iq_gain;
  assign settings_req.write_phase        = complete && write_iq_phase;
  assign settings_req.headroom           = wdata[HEADROOM_BITS-1:0];
  assign settings_req.fields.input_sel   = input_sel_e'(wdata[1:0]);
  assign settings_req.fields.dc_enable   = wdata[FE_DC_ENABLE];
  assign settings_req.fields.dc_freeze   = wdata[FE_DC_FREEZE];
  assign settings_req.fields.dc_shift    = wdata[FE_DC_SHIFT_LSB+:4];
  assign settings_req.fields.iq_enable   = wdata[FE_IQ_ENABLE];
  assign settings_req.fields.iq_gain     = wdata[15:0];
  assign settings_req.fields.iq_phase    = wdata[15:0];
  assign settings_req.state              = time_rsp.state;
  assign settings_req.landed             = time_rsp.settings_landed;
  assign settings_req.cs_first           = !time_rsp.count[2];
  assign settings_req.delay              = delay;

  tbx_settings #(
      .req_t(settings_req_t),
      .rsp_t(settings_rsp_t)
  ) u_settings (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (settings_req),
      .rsp  (settings_rsp)
  );

  assign headroom_shift = settings_rsp.headroom_written;
  assign fe_written     = settings_rsp.fe_written;

  // Sweep sequencer
  // An engine stop that is accepted ends the sweep like its own STOP.
  assign sweep_req.go         = complete && write_sweep_go;
  assign sweep_req.stop       = complete
      && (write_sweep_stop || (write_stop && time_rsp.state == SEQ_RUNNING));
  assign sweep_req.step       = sweep_step;
  assign sweep_req.windows    = sweep_k;
  assign sweep_req.steps      = sweep_count;
  assign sweep_req.end_return = sweep_return;
  assign sweep_req.n          = time_rsp.n_active;
  assign sweep_req.win_start  = time_rsp.win_start;
  assign sweep_req.landed     = time_rsp.landed;
  assign sweep_req.staged     = table_rsp.stage_ready;

  tbx_sweep #(
      .CFG  (CFG),
      .req_t(sweep_req_t),
      .rsp_t(sweep_rsp_t)
  ) u_sweep (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (sweep_req),
      .rsp  (sweep_rsp)
  );

  // Count events in the order of their counter addresses
  assign counter_events = {
    events.saturated,
    events.frame,
    events.win_abort,
    events.drop,
    events.overrange,
    events.synth_clip,
    events.csum_clip
  };

  tbx_counters #(
      .COUNTERS(COUNTERS),
      .WIDTH   (APB_DATA_BITS)
  ) u_counters (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (complete && write_counter),
      .select(counter_index),
      .events(counter_events),
      .value (counter_value)
  );

  // Tone table and staging pass
  assign table_req.complete     = complete;
  assign table_req.host_en      = host_en;
  assign table_req.host_we      = host_we;
  assign table_req.table_bank   = table_bank;
  assign table_req.table_tone   = table_tone;
  assign table_req.host_entry   = {wdata[WORD1_ENABLE], wdata[AMP_BITS-1:0], word0};
  assign table_req.active_bank  = active_bank;
  assign table_req.pending_swap = pending_swap;
  assign table_req.stage_bank   = stage_bank;
  assign table_req.stage_start  = (complete && write_commit) || sweep_rsp.pass;
  assign table_req.stage_cancel = sweep_rsp.cancel;
  assign table_req.landed       = time_rsp.landed;
  assign table_req.n            = n_pending;
  assign table_req.offset       = sweep_owned ? sweep_rsp.offset : '0;
  assign table_req.stage_track  = 1'b0;
  assign table_req.pass_offset  = '0;

  tbx_table #(
      .CFG  (CFG),
      .req_t(table_req_t),
      .rsp_t(table_rsp_t)
  ) u_table (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (table_req),
      .rsp  (table_rsp)
  );

  // Unit register pages
  // A page sees the access only when the strobes are full, so it never writes on a rejected one.
  always_comb begin
    mon_page_req        = '0;
    mon_page_req.write  = write;
    mon_page_req.offset = address[PAGE_OFFSET_BITS-1:0];
    mon_page_req.wdata  = wdata;
    pps_page_req        = mon_page_req;
    mon_page_req.access = access && page_region && (strobe_full || !write)
        && address[PAGE_OFFSET_BITS] == 1'(PAGE_MON);
    pps_page_req.access = access && page_region && (strobe_full || !write)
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

  // Hand pending settings to the sequencer
  // Raise ready in the cycle of the held write, one cycle ahead of pending, so the plan sees the
  // write in its own channel sample. Drop it in the landing cycle, so that a write in the next
  // cycle rises again instead of being taken for the settings that just landed.
  logic settings_write;
  logic settings_ready;

  assign settings_write = settings_req.write_headroom || settings_req.write_control
      || settings_req.write_gain || settings_req.write_phase;
  assign settings_ready = !time_rsp.settings_landed
      && (settings_rsp.pending || (settings_write && time_rsp.state != SEQ_IDLE));

  // Outputs to the other units
  assign time_req.start        = complete && write_start;
  assign time_req.stop         = complete && write_stop;
  assign time_req.change_ready = table_rsp.stage_ready && !sweep_rsp.hold;
  assign time_req.change_new_n = pending_new_n;
  assign time_req.n_pending    = n_pending;
  assign time_req.sweep_pending = sweep_owned ? sweep_rsp.index : '0;
  assign time_req.settings_ready = settings_ready;
  assign time_req.delay        = delay;
  assign time_req.change_track = 1'b0;
  assign time_req.change_off   = 1'b0;
  assign time_req.change_cancel = 1'b0;
  assign time_req.track_on_next = 1'b0;

  assign stage_wr              = table_rsp.stage_wr;
  assign tone_cfg.n_pending    = n_pending;
  assign tone_cfg.delay        = delay;
  assign tone_cfg.delay_wr     = delay_wr;
  assign headroom              = settings_rsp.headroom;
  assign fe_cfg                = settings_rsp.fe_cfg;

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

  a_access_phase :
  assert property (@(posedge clk) disable iff (checks_off)
      access == (apb_req.psel && apb_req.penable))
  else $error("tbx_regs: access phase of the bus flops differs from the bus");

  a_request_captured :
  assert property (@(posedge clk) disable iff (checks_off)
      access |-> address == apb_req.paddr && write == apb_req.pwrite
      && (!write || (wdata == apb_req.pwdata && strobe_full == (apb_req.pstrb == 4'hF))))
  else $error("tbx_regs: access phase differs from the request captured in its setup phase");

  a_register_no_wait :
  assert property (@(posedge clk) disable iff (checks_off) (access && register_hit) |-> ready)
  else $error("tbx_regs: register access waited");

  // Changes
  a_ready_while_pending :
  assert property (@(posedge clk) disable iff (checks_off) table_rsp.stage_ready |-> pending)
  else $error("tbx_regs: change ready without a pending change");

  a_landed_when_ready :
  assert property (@(posedge clk) disable iff (checks_off) time_rsp.landed |-> table_rsp.stage_ready)
  else $error("tbx_regs: landing before staging completed");

  // Sweep and settings
  a_sweep_no_commit :
  assert property (@(posedge clk) disable iff (checks_off)
      (complete && write_commit) |-> !sweep_rsp.running)
  else $error("tbx_regs: commit accepted during a sweep");

  a_pass_idle :
  assert property (@(posedge clk) disable iff (checks_off)
      sweep_rsp.pass |-> !table_rsp.stage_busy && (!pending || time_rsp.landed))
  else $error("tbx_regs: sweep step started over a pending change");

  a_landed_at_start :
  assert property (@(posedge clk) disable iff (checks_off)
      (time_rsp.landed || time_rsp.settings_landed) |-> time_rsp.win_start)
  else $error("tbx_regs: landing pulse away from a window start");

  a_settings_ready_ahead :
  assert property (@(posedge clk) disable iff (checks_off)
      1'b1 |=> settings_rsp.pending == $past(settings_ready))
  else $error("tbx_regs: settings ready differs from the next cycle's pending settings");

  a_pending_n_legal :
  assert property (@(posedge clk) disable iff (checks_off)
      n_pending >= WINDOW_BITS'(N_MIN) && !n_pending[0])
  else $error("tbx_regs: illegal pending window length");
`endif

endmodule
