// Tracking registers

module tbx_track_regs
  import tbx_pkg::*;
#(
    parameter type req_t    = page_req_t,
    parameter type rsp_t    = page_rsp_t,
    parameter type status_t = logic,
    parameter type ctl_t    = logic
) (
    input  logic          clk,
    input  logic          rst_n,
    input  req_t          req,
    output rsp_t          rsp,
    // Only the loop and change flags of the change status are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  status_t       status,
    input  time_rsp_t     time_rsp,
    input  track_status_t track_status,
    /* verilator lint_on UNUSEDSIGNAL */
    output track_mode_e   mode,
    output track_cfg_t    cfg,
    output ctl_t          ctl
);

  localparam int unsigned COUNTERS = 4;
  localparam int unsigned EVENT_BITS = 2;

  // Page offsets
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_MODE = 7'h00;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_STATUS = 7'h04;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_SCALE = 7'h08;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_GAIN = 7'h0C;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_BOUND = 7'h10;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_OUTLIER = 7'h14;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_STEP = 7'h18;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_COUNTERS = 7'h20;

  // Fields and reset values
  localparam int unsigned SCALE_BITS = 5;
  localparam int unsigned GAIN_BITS = 4;
  localparam int unsigned LIMIT_BITS = 16;
  localparam int unsigned COUNT_BITS = 8;
  localparam int unsigned RUNS_LSB = 16;
  localparam int unsigned HYSTERESIS_LSB = 8;
  localparam logic [GAIN_BITS-1:0] GAIN_INIT = GAIN_BITS'(2);
  localparam logic [TRACK_BOUND_BITS-1:0] BOUND_INIT = TRACK_BOUND_BITS'(8);
  localparam logic [LIMIT_BITS-1:0] LIMIT_INIT = LIMIT_BITS'(1024);
  localparam logic [COUNT_BITS-1:0] RUNS_INIT = COUNT_BITS'(8);
  localparam logic [COUNT_BITS-1:0] STEP_INIT = COUNT_BITS'(1);
  localparam logic [COUNT_BITS-1:0] HYSTERESIS_INIT = COUNT_BITS'(32);
  localparam logic [1:0] MODE_RESERVED = 2'd3;

  logic                                   write;
  // Bits above the widest field are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [        APB_DATA_BITS-1:0] wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [                      1:0] counter_index;
  logic                                   counter_hit;
  logic        [        APB_DATA_BITS-1:0] counter_value;
  logic        [COUNTERS-1:0][EVENT_BITS-1:0] counter_events;
  logic        [        APB_DATA_BITS-1:0] rdata;
  logic        [           ERROR_BITS-1:0] fail;
  logic        [        APB_DATA_BITS-1:0] status_word;
  track_mode_e                            mode_written;
  logic                                   mode_on;

  // Accepted requests
  logic                                   write_mode;
  logic                                   write_scale;
  logic                                   write_gain;
  logic                                   write_bound;
  logic                                   write_outlier;
  logic                                   write_step;
  logic                                   write_counter;

  // Register state
  track_mode_e                            mode_q;
  track_cfg_t                             cfg_q;

  // Decode the access
  assign write = req.access && req.write;
  assign wdata = req.wdata;
  assign counter_index = 2'((req.offset - OFFSET_COUNTERS) >> 2);
  assign counter_hit = (req.offset >= OFFSET_COUNTERS)
      && (req.offset < OFFSET_COUNTERS + PAGE_OFFSET_BITS'(4 * COUNTERS));
  assign mode_written = track_mode_e'(wdata[1:0]);
  assign mode_on = (mode_written != TRACK_OFF);

  assign status_word = {
    28'd0, status.track_pass, status.off_pending, track_status.in_flight, time_rsp.track_on
  };

  // Answer the access
  // The checks of a mode write follow the order of the table of rejected requests.
  always_comb begin
    rdata         = '0;
    fail          = '0;
    write_mode    = 1'b0;
    write_scale   = 1'b0;
    write_gain    = 1'b0;
    write_bound   = 1'b0;
    write_outlier = 1'b0;
    write_step    = 1'b0;
    write_counter = 1'b0;

    if (req.offset[1:0] != 2'b00) begin
      fail[ERR_ADDRESS] = 1'b1;
    end else if (req.write) begin
      unique case (req.offset)
        OFFSET_MODE: begin
          if (wdata[1:0] == MODE_RESERVED) begin
            fail[ERR_VALUE] = 1'b1;
          end else if ((mode_on && (status.sweep_running || status.excite_held))
              || status.search.running) begin
            fail[ERR_SWEEP] = 1'b1;
          end else if (!mode_on && status.loop_on && status.pending) begin
            fail[ERR_COMMIT] = 1'b1;
          end else if (mode_on && status.off_pending) begin
            fail[ERR_COMMIT] = 1'b1;
          end else begin
            write_mode = 1'b1;
          end
        end
        OFFSET_SCALE: write_scale = 1'b1;
        OFFSET_GAIN: write_gain = 1'b1;
        OFFSET_BOUND: write_bound = 1'b1;
        OFFSET_OUTLIER: write_outlier = 1'b1;
        OFFSET_STEP: begin
          if (wdata[COUNT_BITS-1:0] == '0) begin
            fail[ERR_VALUE] = 1'b1;
          end else begin
            write_step = 1'b1;
          end
        end
        default: begin
          write_counter = counter_hit;
          fail[ERR_ADDRESS] = !counter_hit;
        end
      endcase
    end else begin
      unique case (req.offset)
        OFFSET_MODE: rdata = APB_DATA_BITS'(mode_q);
        OFFSET_STATUS: rdata = status_word;
        OFFSET_SCALE: rdata = APB_DATA_BITS'(cfg_q.scale);
        OFFSET_GAIN: rdata = APB_DATA_BITS'(cfg_q.gain);
        OFFSET_BOUND: rdata = APB_DATA_BITS'(cfg_q.bound);
        OFFSET_OUTLIER: rdata = {8'd0, cfg_q.outlier_runs, cfg_q.outlier_limit};
        OFFSET_STEP: rdata = {16'd0, cfg_q.hysteresis, cfg_q.step};
        default: begin
          rdata = counter_value;
          fail[ERR_ADDRESS] = !counter_hit;
        end
      endcase
    end
  end

  assign rsp.rdata = rdata;
  assign rsp.fail  = fail;

  // Write the mode and the settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q              <= TRACK_OFF;
      cfg_q.scale         <= '0;
      cfg_q.gain          <= GAIN_INIT;
      cfg_q.bound         <= BOUND_INIT;
      cfg_q.outlier_limit <= LIMIT_INIT;
      cfg_q.outlier_runs  <= RUNS_INIT;
      cfg_q.step          <= STEP_INIT;
      cfg_q.hysteresis    <= HYSTERESIS_INIT;
    end else if (req.access) begin
      if (write_mode) begin
        mode_q <= mode_written;
      end
      if (write_scale) begin
        cfg_q.scale <= wdata[SCALE_BITS-1:0];
      end
      if (write_gain) begin
        cfg_q.gain <= wdata[GAIN_BITS-1:0];
      end
      if (write_bound) begin
        cfg_q.bound <= wdata[TRACK_BOUND_BITS-1:0];
      end
      if (write_outlier) begin
        cfg_q.outlier_limit <= wdata[LIMIT_BITS-1:0];
        cfg_q.outlier_runs  <= wdata[RUNS_LSB+:COUNT_BITS];
      end
      if (write_step) begin
        cfg_q.step       <= wdata[COUNT_BITS-1:0];
        cfg_q.hysteresis <= wdata[HYSTERESIS_LSB+:COUNT_BITS];
      end
    end
  end

  assign mode = mode_q;
  assign cfg  = cfg_q;

  // Hand a mode write on as the return to OFF or as a held setting
  // RUN and HOLD while the loop is on change only the register. OFF while the loop is off and its
  // setting already off does nothing beyond the register.
  assign ctl.write_return  = write && write_mode && !mode_on && status.loop_on;
  assign ctl.write_setting = write && write_mode && !status.loop_on
      && (mode_on || status.track_written);
  assign ctl.setting_on    = mode_on;

  // Count loop events in the order of their counter addresses
  assign counter_events = {
    track_status.bound_hits,
    track_status.reacquires,
    track_status.outliers,
    {1'b0, time_rsp.track_landed}
  };

  tbx_counters #(
      .COUNTERS  (COUNTERS),
      .WIDTH     (APB_DATA_BITS),
      .EVENT_BITS(EVENT_BITS)
  ) u_counters (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (write && write_counter),
      .select(counter_index),
      .events(counter_events),
      .value (counter_value)
  );

`ifndef SYNTHESIS
  logic checks_off;
  assign checks_off = !rst_n;

  a_mode_legal :
  assert property (@(posedge clk) disable iff (checks_off) mode_q != track_mode_e'(MODE_RESERVED))
  else $error("tbx_track_regs: mode holds the reserved value");

  a_step_legal :
  assert property (@(posedge clk) disable iff (checks_off) cfg_q.step != '0)
  else $error("tbx_track_regs: maximum step is zero");

  a_rejected_unchanged :
  assert property (@(posedge clk) disable iff (checks_off)
      req.access && rsp.fail != '0 |=> $stable(cfg_q) && $stable(mode_q))
  else $error("tbx_track_regs: rejected write changed a register");

  a_one_mode_action :
  assert property (@(posedge clk) disable iff (checks_off)
      !(ctl.write_return && ctl.write_setting))
  else $error("tbx_track_regs: mode write both returned and held");

  a_events_legal :
  assert property (@(posedge clk) disable iff (checks_off)
      track_status.outliers <= 2'd2 && track_status.reacquires <= 2'd2
      && track_status.bound_hits <= 2'd2)
  else $error("tbx_track_regs: more than two loop events in a cycle");
`endif

endmodule
