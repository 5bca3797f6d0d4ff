// Main register page

module tbx_main_regs
  import tbx_pkg::*;
#(
    parameter cfg_t CFG      = CFG_PRODUCT,
    parameter type  req_t    = logic,
    parameter type  status_t = logic,
    parameter type  ctl_t    = logic
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  req_t                  req,
    output page_rsp_t             rsp,
    // The table fields of the change status are read by the register file.
    /* verilator lint_off UNUSEDSIGNAL */
    input  status_t               status,
    /* verilator lint_on UNUSEDSIGNAL */
    // Landings reach the change control, not this page.
    /* verilator lint_off UNUSEDSIGNAL */
    input  time_rsp_t             time_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  fe_status_t            fe_status,
    input  events_t               events,
    input  logic [ERROR_BITS-1:0] error_bits,
    input  logic                  track_busy,
    output ctl_t                  ctl
);

  localparam int unsigned TONES = CFG.tones;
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

  // Register values
  localparam logic [APB_DATA_BITS-1:0] BLOCK_ID = 32'h5442_4D58;
  localparam logic [DELAY_BITS-1:0] DELAY_INIT = DELAY_BITS'(DELAY_RESET);
  localparam logic [APB_DATA_BITS-1:0] SWEEP_LIMIT = APB_DATA_BITS'((1 << SWEEP_BITS) - 1);

  // Fields
  localparam int unsigned CONTROL_START = 0;
  localparam int unsigned CONTROL_STOP = 1;
  localparam int unsigned COMMIT_SWAP = 0;
  localparam int unsigned COMMIT_NEW_N = 1;
  localparam int unsigned COMMIT_PLAN = 2;
  localparam int unsigned SWEEP_GO = 0;
  localparam int unsigned SWEEP_STOP = 1;
  localparam int unsigned SWEEP_RUNNING = 16;
  localparam int unsigned SWEEP_LATE = 17;
  localparam int unsigned FE_DC_ENABLE = 4;
  localparam int unsigned FE_DC_FREEZE = 5;
  localparam int unsigned FE_DC_SHIFT_LSB = 8;
  localparam int unsigned FE_IQ_ENABLE = 12;
  localparam logic [1:0] INPUT_RESERVED = 2'd3;

  localparam int unsigned WORDS = 64;
  localparam int unsigned WORD_LSB = 2;

  // Words that answer a read or take a write
  localparam logic [WORDS-1:0] READ_WORDS = (WORDS'(1) << ADDR_ID[7:2])
      | (WORDS'(1) << ADDR_CONFIG[7:2]) | (WORDS'(1) << ADDR_CONTROL[7:2])
      | (WORDS'(1) << ADDR_STATUS[7:2]) | (WORDS'(1) << ADDR_ERROR[7:2])
      | (WORDS'(1) << ADDR_N_NEXT[7:2]) | (WORDS'(1) << ADDR_N_ACTIVE[7:2])
      | (WORDS'(1) << ADDR_N_PENDING[7:2]) | (WORDS'(1) << ADDR_COMMIT[7:2])
      | (WORDS'(1) << ADDR_EPOCH[7:2]) | (WORDS'(1) << ADDR_DELAY[7:2])
      | (WORDS'(1) << ADDR_HEADROOM[7:2]) | (WORDS'(1) << ADDR_FE_CONTROL[7:2])
      | (WORDS'(1) << ADDR_IQ_GAIN[7:2]) | (WORDS'(1) << ADDR_IQ_PHASE[7:2])
      | (WORDS'(1) << ADDR_DC_RE[7:2]) | (WORDS'(1) << ADDR_DC_IM[7:2])
      | (WORDS'(1) << ADDR_COUNT_LO[7:2]) | (WORDS'(1) << ADDR_COUNT_HI[7:2])
      | (WORDS'(1) << ADDR_SWEEP_STEP[7:2]) | (WORDS'(1) << ADDR_SWEEP_K[7:2])
      | (WORDS'(1) << ADDR_SWEEP_COUNT[7:2]) | (WORDS'(1) << ADDR_SWEEP_END[7:2])
      | (WORDS'(1) << ADDR_SWEEP_CONTROL[7:2]) | (WORDS'(1) << ADDR_SWEEP_STATUS[7:2]);
  localparam logic [WORDS-1:0] WRITE_WORDS = (WORDS'(1) << ADDR_CONTROL[7:2])
      | (WORDS'(1) << ADDR_ERROR[7:2]) | (WORDS'(1) << ADDR_N_NEXT[7:2])
      | (WORDS'(1) << ADDR_COMMIT[7:2]) | (WORDS'(1) << ADDR_DELAY[7:2])
      | (WORDS'(1) << ADDR_HEADROOM[7:2]) | (WORDS'(1) << ADDR_FE_CONTROL[7:2])
      | (WORDS'(1) << ADDR_IQ_GAIN[7:2]) | (WORDS'(1) << ADDR_IQ_PHASE[7:2])
      | (WORDS'(1) << ADDR_SWEEP_STEP[7:2]) | (WORDS'(1) << ADDR_SWEEP_K[7:2])
      | (WORDS'(1) << ADDR_SWEEP_COUNT[7:2]) | (WORDS'(1) << ADDR_SWEEP_END[7:2])
      | (WORDS'(1) << ADDR_SWEEP_CONTROL[7:2]);

  logic                             access;
  logic                             write;
  logic         [        WORDS-1:0] word_select;
  logic                             counter_select;
  logic                             address_miss;
  logic         [WORDS-1:0][APB_DATA_BITS-1:0] read_value;
  logic         [APB_DATA_BITS-1:0] wdata;
  logic         [APB_DATA_BITS-1:0] rdata;
  logic         [   ERROR_BITS-1:0] fail;
  logic         [              2:0] counter_index;
  logic         [             31:0] counter_value;
  logic         [     COUNTERS-1:0] counter_events;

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
  logic                             read_count_low;
  logic                             write_sweep_step;
  logic                             write_sweep_k;
  logic                             write_step_count;
  logic                             write_sweep_end;
  logic                             write_sweep_go;
  logic                             write_sweep_stop;

  // Register state
  logic         [  WINDOW_BITS-1:0] n_next;
  logic         [   DELAY_BITS-1:0] delay;
  logic                             delay_wr;
  logic         [   SWEEP_BITS-1:0] sweep_step;
  logic         [   SWEEP_BITS-1:0] sweep_k;
  logic         [   SWEEP_BITS-1:0] sweep_count;
  logic                             sweep_return;
  logic         [             31:0] count_high;
  logic         [APB_DATA_BITS-1:0] status_word;

  assign access = req.access;
  assign write = req.write;
  assign wdata = req.wdata;

  // Decode the access
  assign counter_index = req.offset[4:2];

  // Decode the offset in the cycle before the access
  // The word select is loaded with the register file's copy of the address, so the access cycle
  // only combines live values with flops.
  always_ff @(posedge clk) begin
    if (req.load) begin
      word_select <= WORDS'(1) << req.next_offset[7:WORD_LSB];
    end
  end

  assign counter_select = word_select[ADDR_COUNTERS[7:2]+:COUNTERS] != '0;
  assign address_miss = !counter_select
      && ((write ? WRITE_WORDS : READ_WORDS) & word_select) == '0;

  assign status_word = {
    21'd0,
    status.sweep_running,
    status.settings_pending,
    status.pending_new_n,
    status.pending_swap,
    status.active_bank,
    status.clear_busy,
    status.stage_busy,
    status.pending,
    time_rsp.start_allowed,
    time_rsp.state
  };

  // Gather the read values by word
  always_comb begin
    read_value = '0;
    read_value[ADDR_ID[7:2]] = BLOCK_ID;
    read_value[ADDR_CONFIG[7:2]] = {8'(CFG.taps), 8'(CHANNELS), 16'(TONES)};
    read_value[ADDR_STATUS[7:2]] = status_word;
    read_value[ADDR_ERROR[7:2]] = APB_DATA_BITS'(error_bits);
    read_value[ADDR_N_NEXT[7:2]] = APB_DATA_BITS'(n_next);
    read_value[ADDR_N_ACTIVE[7:2]] = APB_DATA_BITS'(time_rsp.n_active);
    read_value[ADDR_N_PENDING[7:2]] = APB_DATA_BITS'(status.n_pending);
    read_value[ADDR_EPOCH[7:2]] = time_rsp.epoch;
    read_value[ADDR_DELAY[7:2]] = APB_DATA_BITS'(delay);
    read_value[ADDR_HEADROOM[7:2]] = APB_DATA_BITS'(status.headroom_written);
    read_value[ADDR_FE_CONTROL[7:2]][1:0] = status.fe_written.input_sel;
    read_value[ADDR_FE_CONTROL[7:2]][FE_DC_ENABLE] = status.fe_written.dc_enable;
    read_value[ADDR_FE_CONTROL[7:2]][FE_DC_FREEZE] = status.fe_written.dc_freeze;
    read_value[ADDR_FE_CONTROL[7:2]][FE_DC_SHIFT_LSB+:4] = status.fe_written.dc_shift;
    read_value[ADDR_FE_CONTROL[7:2]][FE_IQ_ENABLE] = status.fe_written.iq_enable;
    read_value[ADDR_IQ_GAIN[7:2]] = APB_DATA_BITS'(unsigned'(status.fe_written.iq_gain));
    read_value[ADDR_IQ_PHASE[7:2]] = APB_DATA_BITS'(unsigned'(status.fe_written.iq_phase));
    read_value[ADDR_DC_RE[7:2]] = fe_status.dc_re;
    read_value[ADDR_DC_IM[7:2]] = fe_status.dc_im;
    read_value[ADDR_COUNT_LO[7:2]] = time_rsp.count[31:0];
    read_value[ADDR_COUNT_HI[7:2]] = count_high;
    read_value[ADDR_SWEEP_STEP[7:2]] = APB_DATA_BITS'(sweep_step);
    read_value[ADDR_SWEEP_K[7:2]] = APB_DATA_BITS'(sweep_k);
    read_value[ADDR_SWEEP_COUNT[7:2]] = APB_DATA_BITS'(sweep_count);
    read_value[ADDR_SWEEP_END[7:2]] = APB_DATA_BITS'(sweep_return);
    read_value[ADDR_SWEEP_STATUS[7:2]][SWEEP_BITS-1:0] = time_rsp.sweep_active;
    read_value[ADDR_SWEEP_STATUS[7:2]][SWEEP_RUNNING] = status.sweep_running;
    read_value[ADDR_SWEEP_STATUS[7:2]][SWEEP_LATE] = status.sweep_late;
  end

  // Answer the access
  // The writes are told apart by the registered word select, which holds exactly one bit.
  always_comb begin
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
    read_count_low   = 1'b0;
    write_sweep_step = 1'b0;
    write_sweep_k    = 1'b0;
    write_step_count = 1'b0;
    write_sweep_end  = 1'b0;
    write_sweep_go   = 1'b0;
    write_sweep_stop = 1'b0;

    if (write) begin
      if (word_select[ADDR_CONTROL[7:2]]) begin
        if (wdata[CONTROL_START] && wdata[CONTROL_STOP]) begin
          fail[ERR_VALUE] = 1'b1;
        end else if (wdata[CONTROL_START] && !time_rsp.start_allowed) begin
          fail[ERR_START] = 1'b1;
        end else begin
          write_start = wdata[CONTROL_START];
          write_stop  = wdata[CONTROL_STOP];
        end
      end

      write_error = word_select[ADDR_ERROR[7:2]];

      if (word_select[ADDR_N_NEXT[7:2]]) begin
        if (wdata < APB_DATA_BITS'(N_MIN) || wdata > APB_DATA_BITS'(N_MAX) || wdata[0]) begin
          fail[ERR_N_ILLEGAL] = 1'b1;
        end else begin
          write_n_next = 1'b1;
        end
      end

      if (word_select[ADDR_COMMIT[7:2]]) begin
        if (!wdata[COMMIT_SWAP] && !wdata[COMMIT_NEW_N] && !wdata[COMMIT_PLAN]) begin
          fail[ERR_VALUE] = 1'b1;
        end else if (status.sweep_running || status.search.running) begin
          fail[ERR_SWEEP] = 1'b1;
        end else if (status.pending) begin
          fail[ERR_COMMIT] = 1'b1;
        end else begin
          write_commit = 1'b1;
        end
      end

      if (word_select[ADDR_DELAY[7:2]]) begin
        if (wdata < APB_DATA_BITS'(DELAY_MIN) || wdata > APB_DATA_BITS'(DELAY_MAX)
            || time_rsp.state != SEQ_IDLE) begin
          fail[ERR_DELAY] = 1'b1;
        end else begin
          write_delay = 1'b1;
        end
      end

      write_headroom = word_select[ADDR_HEADROOM[7:2]];

      if (word_select[ADDR_FE_CONTROL[7:2]]) begin
        if (wdata[1:0] == INPUT_RESERVED) begin
          fail[ERR_VALUE] = 1'b1;
        end else begin
          write_fe_control = 1'b1;
        end
      end

      write_iq_gain    = word_select[ADDR_IQ_GAIN[7:2]];
      write_iq_phase   = word_select[ADDR_IQ_PHASE[7:2]];
      write_sweep_step = word_select[ADDR_SWEEP_STEP[7:2]];

      if (word_select[ADDR_SWEEP_K[7:2]] || word_select[ADDR_SWEEP_COUNT[7:2]]) begin
        if (wdata == '0 || wdata > SWEEP_LIMIT) begin
          fail[ERR_VALUE] = 1'b1;
        end else begin
          write_sweep_k    = word_select[ADDR_SWEEP_K[7:2]];
          write_step_count = word_select[ADDR_SWEEP_COUNT[7:2]];
        end
      end

      write_sweep_end = word_select[ADDR_SWEEP_END[7:2]];

      if (word_select[ADDR_SWEEP_CONTROL[7:2]]) begin
        if (wdata[SWEEP_GO] && wdata[SWEEP_STOP]) begin
          fail[ERR_VALUE] = 1'b1;
        end else if (wdata[SWEEP_GO] && (status.sweep_running || status.search.running
            || status.pending || time_rsp.state != SEQ_RUNNING || track_busy)) begin
          fail[ERR_SWEEP] = 1'b1;
        end else begin
          write_sweep_go   = wdata[SWEEP_GO];
          write_sweep_stop = wdata[SWEEP_STOP];
        end
      end

      write_counter = counter_select;
    end else begin
      for (int word = 0; word < WORDS; word++) begin
        rdata |= word_select[word] ? read_value[word] : '0;
      end
      rdata |= counter_select ? counter_value : '0;
      read_count_low = word_select[ADDR_COUNT_LO[7:2]];
    end

    fail[ERR_ADDRESS] = address_miss;
  end

  assign rsp.rdata = rdata;
  assign rsp.fail  = fail;

  // Write the control registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n_next         <= WINDOW_BITS'(N_RESET);
      delay          <= DELAY_INIT;
      delay_wr       <= 1'b0;
      count_high     <= '0;
      sweep_step     <= '0;
      sweep_k        <= SWEEP_BITS'(1);
      sweep_count    <= SWEEP_BITS'(1);
      sweep_return   <= 1'b0;
    end else begin
      delay_wr <= access && write_delay;
      if (access) begin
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
      end
    end
  end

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
      .clear (access && write_counter),
      .select(counter_index),
      .events(counter_events),
      .value (counter_value)
  );

  // Hand the accepted requests on
  assign ctl.start          = access && write_start;
  assign ctl.stop           = access && write_stop;
  assign ctl.commit         = access && write_commit;
  assign ctl.swap           = wdata[COMMIT_SWAP];
  assign ctl.new_n          = wdata[COMMIT_NEW_N];
  assign ctl.plan           = wdata[COMMIT_PLAN];
  assign ctl.write_error    = access && write_error;
  assign ctl.sweep_go       = access && write_sweep_go;
  assign ctl.sweep_stop     = access && write_sweep_stop;
  assign ctl.write_headroom = access && write_headroom;
  assign ctl.write_control  = access && write_fe_control;
  assign ctl.write_gain     = access && write_iq_gain;
  assign ctl.write_phase    = access && write_iq_phase;
  assign ctl.n_next         = n_next;
  assign ctl.delay          = delay;
  assign ctl.delay_wr       = delay_wr;
  assign ctl.sweep_step     = sweep_step;
  assign ctl.sweep_k        = sweep_k;
  assign ctl.sweep_count    = sweep_count;
  assign ctl.sweep_return   = sweep_return;

`ifndef SYNTHESIS
  // Keep the reset off the sampled signals
  logic checks_off;
  assign checks_off = !rst_n;

  a_one_command :
  assert property (@(posedge clk) disable iff (checks_off)
      $onehot0({ctl.start, ctl.stop, ctl.commit, ctl.sweep_go, ctl.sweep_stop, ctl.write_headroom,
                ctl.write_control, ctl.write_gain, ctl.write_phase}))
  else $error("tbx_main_regs: one access gave two commands");

  a_rejected_no_command :
  assert property (@(posedge clk) disable iff (checks_off)
      fail != '0 |-> !(ctl.start || ctl.stop || ctl.commit || ctl.sweep_go || ctl.sweep_stop))
  else $error("tbx_main_regs: rejected write gave a command");
`endif

endmodule
