// PPS registers

module tbx_pps_regs
  import tbx_pkg::*;
#(
    parameter type req_t = page_req_t,
    parameter type rsp_t = page_rsp_t
) (
    input  logic        clk,
    input  logic        rst_n,
    input  req_t        req,
    output rsp_t        rsp,
    // Only the start permission is needed from the sequencer.
    /* verilator lint_off UNUSEDSIGNAL */
    input  time_rsp_t   time_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output pps_cfg_t    pps_cfg,
    input  pps_status_t pps_status
);

  localparam int unsigned COUNTERS = 5;
  localparam int unsigned WIDTH_BITS = 16;
  localparam int unsigned PERIOD_BITS = 32;
  localparam int unsigned TOLERANCE_BITS = 16;
  localparam int unsigned LIMIT_BITS = 8;
  localparam int unsigned LOAD_ALIGN_BITS = 4;

  // Page offsets
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_CONTROL = 7'h00;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_CONFIG = 7'h04;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_WIDTH = 7'h08;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_PERIOD = 7'h0C;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_TOLERANCE = 7'h10;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_LOAD_LO = 7'h14;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_LOAD_HI = 7'h18;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_STATUS = 7'h1C;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_CAPTURE_LO = 7'h20;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_CAPTURE_HI = 7'h24;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_COUNTERS = 7'h28;

  // Fields and reset values
  localparam int unsigned CONTROL_ARM = 0;
  localparam int unsigned CONTROL_DISARM = 1;
  localparam int unsigned CONFIG_ENABLE = 0;
  localparam int unsigned CONFIG_LIMIT_LSB = 8;
  localparam logic [LIMIT_BITS-1:0] LIMIT_INIT = LIMIT_BITS'(3);
  localparam logic [WIDTH_BITS-1:0] WIDTH_INIT = WIDTH_BITS'(16);
  localparam logic [PERIOD_BITS-1:0] PERIOD_INIT = PERIOD_BITS'(1_800_000_000);
  localparam logic [TOLERANCE_BITS-1:0] TOLERANCE_INIT = TOLERANCE_BITS'(1_800);

  logic                      read;
  logic [ APB_DATA_BITS-1:0] wdata;
  logic [               2:0] counter_index;
  logic                      counter_hit;
  logic [ APB_DATA_BITS-1:0] counter_value;
  logic [ APB_DATA_BITS-1:0] rdata;
  logic [    ERROR_BITS-1:0] fail;

  // Accepted requests
  logic                      write_arm;
  logic                      write_disarm;
  logic                      write_config;
  logic                      write_width;
  logic                      write_period;
  logic                      write_tolerance;
  logic                      write_load_low;
  logic                      write_load_high;
  logic                      write_counter;
  logic                      read_capture_low;

  // Register state
  logic                      enable;
  logic [    LIMIT_BITS-1:0] miss_limit;
  logic [    WIDTH_BITS-1:0] min_width;
  logic [   PERIOD_BITS-1:0] period;
  logic [TOLERANCE_BITS-1:0] tolerance;
  logic [     TIME_BITS-1:0] load_time;
  logic [ APB_DATA_BITS-1:0] capture_high;
  logic [      COUNTERS-1:0] event_bits;

  // Decode the access
  assign read = req.access && !req.write;
  assign wdata = req.wdata;
  assign counter_index = 3'((req.offset - OFFSET_COUNTERS) >> 2);
  assign counter_hit = (req.offset >= OFFSET_COUNTERS)
      && (req.offset < OFFSET_COUNTERS + PAGE_OFFSET_BITS'(4 * COUNTERS));

  // Answer the access
  always_comb begin
    rdata            = '0;
    fail             = '0;
    write_arm        = 1'b0;
    write_disarm     = 1'b0;
    write_config     = 1'b0;
    write_width      = 1'b0;
    write_period     = 1'b0;
    write_tolerance  = 1'b0;
    write_load_low   = 1'b0;
    write_load_high  = 1'b0;
    write_counter    = 1'b0;
    read_capture_low = 1'b0;

    if (req.offset[1:0] != 2'b00) begin
      fail[ERR_ADDRESS] = 1'b1;
    end else if (req.write) begin
      unique case (req.offset)
        OFFSET_CONTROL: begin
          if (wdata[CONTROL_ARM] && wdata[CONTROL_DISARM]) begin
            fail[ERR_VALUE] = 1'b1;
          end else if (wdata[CONTROL_ARM] && !time_rsp.start_allowed) begin
            fail[ERR_START] = 1'b1;
          end else begin
            write_arm    = wdata[CONTROL_ARM];
            write_disarm = wdata[CONTROL_DISARM];
          end
        end
        OFFSET_CONFIG: write_config = 1'b1;
        OFFSET_WIDTH: begin
          fail[ERR_VALUE] = enable;
          write_width     = !enable;
        end
        OFFSET_PERIOD: begin
          fail[ERR_VALUE] = enable;
          write_period    = !enable;
        end
        OFFSET_TOLERANCE: begin
          fail[ERR_VALUE] = enable;
          write_tolerance = !enable;
        end
        OFFSET_LOAD_LO: begin
          if (wdata[LOAD_ALIGN_BITS-1:0] != '0 || pps_status.armed) begin
            fail[ERR_VALUE] = 1'b1;
          end else begin
            write_load_low = 1'b1;
          end
        end
        OFFSET_LOAD_HI: begin
          fail[ERR_VALUE] = pps_status.armed;
          write_load_high = !pps_status.armed;
        end
        default: begin
          write_counter     = counter_hit;
          fail[ERR_ADDRESS] = !counter_hit;
        end
      endcase
    end else begin
      unique case (req.offset)
        OFFSET_CONTROL:    rdata = '0;
        OFFSET_CONFIG: begin
          rdata[CONFIG_ENABLE] = enable;
          rdata[CONFIG_LIMIT_LSB+:LIMIT_BITS] = miss_limit;
        end
        OFFSET_WIDTH:      rdata = APB_DATA_BITS'(min_width);
        OFFSET_PERIOD:     rdata = period;
        OFFSET_TOLERANCE:  rdata = APB_DATA_BITS'(tolerance);
        OFFSET_LOAD_LO:    rdata = load_time[APB_DATA_BITS-1:0];
        OFFSET_LOAD_HI:    rdata = load_time[TIME_BITS-1:APB_DATA_BITS];
        OFFSET_STATUS:     rdata = {30'd0, pps_status.armed, pps_status.locked};
        OFFSET_CAPTURE_LO: begin
          rdata            = pps_status.capture[APB_DATA_BITS-1:0];
          read_capture_low = 1'b1;
        end
        OFFSET_CAPTURE_HI: rdata = capture_high;
        default: begin
          rdata             = counter_value;
          fail[ERR_ADDRESS] = !counter_hit;
        end
      endcase
    end
  end

  assign rsp.rdata = (read && fail == '0) ? rdata : '0;
  assign rsp.fail  = req.access ? fail : '0;

  // Write the settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable       <= 1'b0;
      miss_limit   <= LIMIT_INIT;
      min_width    <= WIDTH_INIT;
      period       <= PERIOD_INIT;
      tolerance    <= TOLERANCE_INIT;
      load_time    <= '0;
      capture_high <= '0;
    end else if (req.access) begin
      if (write_config) begin
        enable     <= wdata[CONFIG_ENABLE];
        miss_limit <= wdata[CONFIG_LIMIT_LSB+:LIMIT_BITS];
      end
      if (write_width) begin
        min_width <= wdata[WIDTH_BITS-1:0];
      end
      if (write_period) begin
        period <= wdata;
      end
      if (write_tolerance) begin
        tolerance <= wdata[TOLERANCE_BITS-1:0];
      end
      if (write_load_low) begin
        load_time[APB_DATA_BITS-1:0] <= wdata;
      end
      if (write_load_high) begin
        load_time[TIME_BITS-1:APB_DATA_BITS] <= wdata;
      end
      if (read_capture_low) begin
        capture_high <= pps_status.capture[TIME_BITS-1:APB_DATA_BITS];
      end
    end
  end

  // Count events
  assign event_bits = {
    pps_status.reacquire,
    pps_status.missing,
    pps_status.outside,
    pps_status.runt,
    pps_status.qualified
  };

  tbx_counters #(
      .COUNTERS(COUNTERS),
      .WIDTH   (APB_DATA_BITS)
  ) u_counters (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (req.access && write_counter),
      .select(counter_index),
      .events(event_bits),
      .value (counter_value)
  );

  // Settings and commands to the sequencer
  always_comb begin
    pps_cfg            = '0;
    pps_cfg.enable     = enable;
    pps_cfg.arm        = req.access && write_arm;
    pps_cfg.disarm     = req.access && write_disarm;
    pps_cfg.min_width  = min_width;
    pps_cfg.period     = period;
    pps_cfg.tolerance  = tolerance;
    pps_cfg.miss_limit = miss_limit;
    pps_cfg.load_time  = load_time;
  end

`ifndef SYNTHESIS
  // Keep the reset off the sampled signals
  logic checks_off;
  assign checks_off = !rst_n;

  a_arm_allowed :
  assert property (@(posedge clk) disable iff (checks_off) pps_cfg.arm |-> time_rsp.start_allowed)
  else $error("tbx_pps_regs: arm accepted while a start is not allowed");

  a_arm_or_disarm :
  assert property (@(posedge clk) disable iff (checks_off) !(pps_cfg.arm && pps_cfg.disarm))
  else $error("tbx_pps_regs: arm and disarm together");

  a_load_aligned :
  assert property (@(posedge clk) disable iff (checks_off) load_time[LOAD_ALIGN_BITS-1:0] == '0)
  else $error("tbx_pps_regs: load time not a multiple of 16");

  a_settings_still :
  assert property (@(posedge clk) disable iff (checks_off) enable |=> $stable(
      {min_width, period, tolerance}
  ))
  else $error("tbx_pps_regs: qualifier settings changed while enabled");

  a_load_still :
  assert property (@(posedge clk) disable iff (checks_off) pps_status.armed |=> $stable(load_time))
  else $error("tbx_pps_regs: load time changed while armed");
`endif

endmodule
