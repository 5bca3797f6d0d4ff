// Capture registers

module tbx_capture_regs
  import tbx_pkg::*;
#(
    parameter type req_t    = page_req_t,
    parameter type rsp_t    = page_rsp_t,
    parameter type status_t = logic
) (
    input  logic            clk,
    input  logic            rst_n,
    input  req_t            req,
    output rsp_t            rsp,
    // Only the capture setting as written is read from the change status, and only the capture
    // tag from the sequencer and the counts from the capture unit.
    /* verilator lint_off UNUSEDSIGNAL */
    input  status_t         status,
    input  time_rsp_t       time_rsp,
    input  capture_status_t capture_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input  event_status_t   event_status,
    output capture_cfg_t    cfg,
    output logic            write_mode
);

  localparam int unsigned COUNTERS = 8;
  localparam int unsigned EVENT_BITS = TONE_INDEX_BITS + 1;
  localparam int unsigned STEP_BITS = 2;
  localparam int unsigned COUNTER_ABORTED = 4;

  // Page offsets
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_MODE = 7'h00;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_STATUS = 7'h04;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_CONTROL = 7'h08;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_TIMING = 7'h0C;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_COINCIDENCE = 7'h10;
  localparam logic [1:0] COUNTER_BLOCK = 2'b01;

  // Fields
  localparam int unsigned MODE_ON = 0;
  localparam int unsigned MODE_SELECT_LSB = 4;
  localparam int unsigned CONTROL_NEGATIVE = 0;
  localparam int unsigned CONTROL_VETO = 1;
  localparam int unsigned CONTROL_GAIN_LSB = 8;
  localparam int unsigned CONTROL_END_LSB = 12;
  localparam int unsigned SHIFT_BITS = 4;
  localparam int unsigned TIMING_LENGTH_LSB = 8;
  localparam int unsigned TIMING_WARMUP_LSB = 16;
  localparam logic [1:0] SELECT_RESERVED = 2'd3;

  // Reset values
  localparam logic [SHIFT_BITS-1:0] GAIN_INIT = SHIFT_BITS'(4);
  localparam logic [SHIFT_BITS-1:0] END_INIT = SHIFT_BITS'(1);
  localparam logic [PULSE_COUNT_BITS-1:0] HOLDOFF_INIT = PULSE_COUNT_BITS'(4);
  localparam logic [PULSE_COUNT_BITS-1:0] LENGTH_INIT = PULSE_COUNT_BITS'(64);
  localparam logic [PULSE_COUNT_BITS-1:0] WARMUP_INIT = PULSE_COUNT_BITS'(16);
  localparam logic [COINCIDENCE_BITS-1:0] COINCIDENCE_INIT = COINCIDENCE_BITS'(16);

  logic                                         write;
  // Bits above the widest field are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [   APB_DATA_BITS-1:0]          wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         counter_hit;
  logic         [                 2:0]          counter_index;
  logic         [   APB_DATA_BITS-1:0]          counter_value;
  logic         [        COUNTERS-1:0][EVENT_BITS-1:0] counter_events;
  logic         [   APB_DATA_BITS-1:0]          rdata;
  logic         [      ERROR_BITS-1:0]          fail;
  capture_tag_t                                 mode_written;
  logic                                         mode_legal;

  // Accepted requests
  logic                                         write_control;
  logic                                         write_timing;
  logic                                         write_coincidence;
  logic                                         write_counter;

  capture_cfg_t                                 cfg_q;

  // Decode the access
  assign write = req.access && req.write;
  assign wdata = req.wdata;
  assign counter_hit = (req.offset[PAGE_OFFSET_BITS-1:5] == COUNTER_BLOCK);
  assign counter_index = req.offset[4:2];

  assign mode_written.on = wdata[MODE_ON];
  assign mode_written.output_sel = output_sel_e'(wdata[MODE_SELECT_LSB+:2]);
  assign mode_legal = (wdata[MODE_SELECT_LSB+:2] != SELECT_RESERVED)
      && (mode_written.on || mode_written.output_sel == OUTPUT_WINDOWS);

  // Answer the access
  always_comb begin
    rdata             = '0;
    fail              = '0;
    write_mode        = 1'b0;
    write_control     = 1'b0;
    write_timing      = 1'b0;
    write_coincidence = 1'b0;
    write_counter     = 1'b0;

    if (req.offset[1:0] != 2'b00) begin
      fail[ERR_ADDRESS] = 1'b1;
    end else if (req.write) begin
      unique case (req.offset)
        OFFSET_MODE: begin
          fail[ERR_VALUE] = !mode_legal;
          write_mode      = write && mode_legal;
        end
        OFFSET_CONTROL: begin
          if (wdata[CONTROL_GAIN_LSB+:SHIFT_BITS] > SHIFT_BITS'(GAIN_SHIFT_MAX)) begin
            fail[ERR_VALUE] = 1'b1;
          end else begin
            write_control = 1'b1;
          end
        end
        OFFSET_TIMING: begin
          if (wdata[TIMING_LENGTH_LSB+:PULSE_COUNT_BITS] < PULSE_COUNT_BITS'(LENGTH_MIN)) begin
            fail[ERR_VALUE] = 1'b1;
          end else begin
            write_timing = 1'b1;
          end
        end
        OFFSET_COINCIDENCE: write_coincidence = 1'b1;
        default: begin
          write_counter     = counter_hit;
          fail[ERR_ADDRESS] = !counter_hit;
        end
      endcase
    end else begin
      unique case (req.offset)
        OFFSET_MODE: begin
          rdata[MODE_ON] = status.capture_written.on;
          rdata[MODE_SELECT_LSB+:2] = status.capture_written.output_sel;
        end
        OFFSET_STATUS: begin
          rdata[MODE_ON] = time_rsp.capture.on;
          rdata[MODE_SELECT_LSB+:2] = time_rsp.capture.output_sel;
        end
        OFFSET_CONTROL: begin
          rdata[CONTROL_NEGATIVE] = cfg_q.negative;
          rdata[CONTROL_VETO] = cfg_q.veto;
          rdata[CONTROL_GAIN_LSB+:SHIFT_BITS] = cfg_q.gain;
          rdata[CONTROL_END_LSB+:SHIFT_BITS] = cfg_q.end_shift;
        end
        OFFSET_TIMING: rdata = {8'd0, cfg_q.warmup, cfg_q.max_length, cfg_q.holdoff};
        OFFSET_COINCIDENCE: rdata = APB_DATA_BITS'(cfg_q.coincidence);
        default: begin
          rdata             = counter_value;
          fail[ERR_ADDRESS] = !counter_hit;
        end
      endcase
    end
  end

  assign rsp.rdata = rdata;
  assign rsp.fail  = fail;

  // Write the settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q.negative    <= 1'b1;
      cfg_q.veto        <= 1'b0;
      cfg_q.gain        <= GAIN_INIT;
      cfg_q.end_shift   <= END_INIT;
      cfg_q.holdoff     <= HOLDOFF_INIT;
      cfg_q.max_length  <= LENGTH_INIT;
      cfg_q.warmup      <= WARMUP_INIT;
      cfg_q.coincidence <= COINCIDENCE_INIT;
    end else if (write) begin
      if (write_control) begin
        cfg_q.negative  <= wdata[CONTROL_NEGATIVE];
        cfg_q.veto      <= wdata[CONTROL_VETO];
        cfg_q.gain      <= wdata[CONTROL_GAIN_LSB+:SHIFT_BITS];
        cfg_q.end_shift <= wdata[CONTROL_END_LSB+:SHIFT_BITS];
      end
      if (write_timing) begin
        cfg_q.holdoff    <= wdata[PULSE_COUNT_BITS-1:0];
        cfg_q.max_length <= wdata[TIMING_LENGTH_LSB+:PULSE_COUNT_BITS];
        cfg_q.warmup     <= wdata[TIMING_WARMUP_LSB+:PULSE_COUNT_BITS];
      end
      if (write_coincidence) begin
        cfg_q.coincidence <= wdata[COINCIDENCE_BITS-1:0];
      end
    end
  end

  assign cfg = cfg_q;

  // Count capture events in the order of their counter addresses
  assign counter_events = {
    EVENT_BITS'(event_status.drop),
    EVENT_BITS'(event_status.coincident),
    EVENT_BITS'(capture_status.truncated),
    EVENT_BITS'(capture_status.aborted),
    EVENT_BITS'(event_status.vetoed),
    EVENT_BITS'(event_status.lost),
    EVENT_BITS'(event_status.sent),
    EVENT_BITS'(capture_status.triggers)
  };

  tbx_counters #(
      .COUNTERS  (COUNTERS),
      .WIDTH     (APB_DATA_BITS),
      .EVENT_BITS(EVENT_BITS),
      .STEP_BITS (STEP_BITS),
      .SUMMED    (COUNTERS'(1) << COUNTER_ABORTED)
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

  a_settings_legal :
  assert property (@(posedge clk) disable iff (checks_off)
      cfg_q.gain <= SHIFT_BITS'(GAIN_SHIFT_MAX) && cfg_q.max_length >= PULSE_COUNT_BITS'(LENGTH_MIN))
  else $error("tbx_capture_regs: gain shift above 12 or maximum length below 2");

  a_rejected_unchanged :
  assert property (@(posedge clk) disable iff (checks_off)
      req.access && rsp.fail != '0 |=> $stable(cfg_q))
  else $error("tbx_capture_regs: rejected write changed a register");

  a_mode_write_legal :
  assert property (@(posedge clk) disable iff (checks_off) write_mode |-> req.access && mode_legal)
  else $error("tbx_capture_regs: illegal capture setting accepted");

  a_events_legal :
  assert property (@(posedge clk) disable iff (checks_off)
      capture_status.triggers <= 2'd2 && capture_status.truncated <= 2'd2
      && event_status.lost <= 2'd2)
  else $error("tbx_capture_regs: more than two capture events of a kind in a cycle");
`endif

endmodule
