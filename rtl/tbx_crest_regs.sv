// Crest registers

module tbx_crest_regs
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
    // Only the excitation, plan, search, pending and sweep fields of the change status are read,
    // and only the state from the sequencer.
    /* verilator lint_off UNUSEDSIGNAL */
    input  status_t         status,
    input  time_rsp_t       time_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            track_busy,
    input  crest_report_t   report,
    output crest_page_ctl_t ctl
);

  localparam int unsigned COUNTERS = 2;
  localparam int unsigned COUNTER_WINDOWS = 0;
  localparam int unsigned COUNTER_OVERS = 1;

  // Page offsets
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_EXCITATION = 7'h00;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_EXCITATION_STATUS = 7'h04;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_PLAN_NEXT = 7'h08;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_PLAN_NEXT_SEED = 7'h0C;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_PLAN_ACTIVE = 7'h10;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_PLAN_ACTIVE_SEED = 7'h14;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_TIME = 7'h20;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_PEAK = 7'h24;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_POWER_LO = 7'h28;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_POWER_HI = 7'h2C;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_DAC_SATS = 7'h30;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_CSUM_SATS = 7'h34;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_WINDOWS = 7'h38;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_MAX_PEAK = 7'h3C;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_LIMIT = 7'h40;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_OVERS = 7'h44;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_CREST_STATUS = 7'h48;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_SEARCH_COUNT = 7'h60;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_SEARCH_BASE = 7'h64;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_SEARCH_CONTROL = 7'h68;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_SEARCH_STATUS = 7'h6C;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_BEST_SEED = 7'h70;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_BEST_PEAK = 7'h74;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_BEST_SATS = 7'h78;

  // Fields
  localparam int unsigned EXCITATION_HELD = 1;
  localparam int unsigned SEARCH_GO = 0;
  localparam int unsigned SEARCH_STOP = 1;
  localparam int unsigned SEARCH_RUNNING = 0;
  localparam int unsigned SEARCH_DONE = 1;
  localparam int unsigned SEARCH_ENDED = 2;
  localparam int unsigned SEARCH_MEASURED_LSB = 8;
  localparam int unsigned SEARCH_BEST_LSB = 16;
  localparam int unsigned STATUS_OVER = 0;
  localparam int unsigned POWER_HIGH_BITS = CREST_POWER_BITS - APB_DATA_BITS;

  // Reset values
  localparam logic [SEED_BITS-1:0] SEED_INIT = SEED_BITS'(1);
  localparam logic [CREST_PEAK_BITS-1:0] LIMIT_INIT = CREST_PEAK_BITS'(32767);
  localparam logic [SEARCH_COUNT_BITS-1:0] COUNT_INIT = SEARCH_COUNT_BITS'(1);

  logic                               write;
  logic  [    APB_DATA_BITS-1:0]      wdata;
  logic  [    APB_DATA_BITS-1:0]      rdata;
  logic  [       ERROR_BITS-1:0]      fail;
  logic                               search_busy;
  logic                               base_legal;
  logic                               counter_hit;
  logic                               counter_index;
  logic  [    APB_DATA_BITS-1:0]      counter_value;
  logic  [         COUNTERS-1:0][0:0] counter_events;
  logic                               over;

  // Accepted requests
  logic                               write_excite;
  logic                               write_plan;
  logic                               write_seed;
  logic                               write_max_peak;
  logic                               write_limit;
  logic                               write_status;
  logic                               write_count;
  logic                               write_base;
  logic                               write_go;
  logic                               write_stop;
  logic                               write_counter;

  // Register state
  plan_t                              plan_next;
  logic  [  CREST_PEAK_BITS-1:0]      limit;
  logic  [SEARCH_COUNT_BITS-1:0]      search_count;
  logic  [        SEED_BITS-1:0]      search_base;
  logic                               over_status;
  logic  [  CREST_PEAK_BITS-1:0]      max_peak;
  logic  [                 31:0]      result_time;
  logic  [  CREST_PEAK_BITS-1:0]      result_peak;
  logic  [ CREST_POWER_BITS-1:0]      result_power;
  logic  [ CREST_COUNT_BITS-1:0]      result_dac_sats;
  logic  [ CREST_COUNT_BITS-1:0]      result_csum_sats;

  // Decode the access
  assign write = req.access && req.write;
  assign wdata = req.wdata;
  assign counter_hit = req.offset == OFFSET_WINDOWS || req.offset == OFFSET_OVERS;
  assign counter_index = req.offset == OFFSET_OVERS;
  assign search_busy = status.search.running;

  // Check that the seeds b to b + M - 1 are all above zero and below 2^32
  // b > 2^32 - M holds exactly when the inverted base is below M - 1, which only a base with its
  // high bits all set can meet, so no wide adder is needed.
  assign base_legal = search_base != '0
      && !((&search_base[SEED_BITS-1:SEARCH_COUNT_BITS])
      && ~search_base[SEARCH_COUNT_BITS-1:0] < search_count - 1'b1);

  // Answer the access
  always_comb begin
    rdata          = '0;
    fail           = '0;
    write_excite   = 1'b0;
    write_plan     = 1'b0;
    write_seed     = 1'b0;
    write_max_peak = 1'b0;
    write_limit    = 1'b0;
    write_status   = 1'b0;
    write_count    = 1'b0;
    write_base     = 1'b0;
    write_go       = 1'b0;
    write_stop     = 1'b0;
    write_counter  = 1'b0;

    if (req.offset[1:0] != 2'b00) begin
      fail[ERR_ADDRESS] = 1'b1;
    end else if (req.write) begin
      unique case (req.offset)
        OFFSET_EXCITATION: begin
          if (track_busy || search_busy) begin
            fail[ERR_SWEEP] = 1'b1;
          end else begin
            write_excite = 1'b1;
          end
        end
        OFFSET_PLAN_NEXT:    write_plan = 1'b1;
        OFFSET_PLAN_NEXT_SEED: begin
          fail[ERR_VALUE] = wdata == '0;
          write_seed      = wdata != '0;
        end
        OFFSET_MAX_PEAK:     write_max_peak = 1'b1;
        OFFSET_LIMIT:        write_limit = 1'b1;
        OFFSET_CREST_STATUS: write_status = 1'b1;
        OFFSET_SEARCH_COUNT: begin
          if (wdata == '0 || wdata > APB_DATA_BITS'(SEARCH_MAX)) begin
            fail[ERR_VALUE] = 1'b1;
          end else begin
            write_count = 1'b1;
          end
        end
        OFFSET_SEARCH_BASE:  write_base = 1'b1;
        OFFSET_SEARCH_CONTROL: begin
          if (wdata[SEARCH_GO] && (wdata[SEARCH_STOP] || !base_legal)) begin
            fail[ERR_VALUE] = 1'b1;
          end else if (wdata[SEARCH_GO] && (search_busy || status.pending || status.sweep_running
              || track_busy || time_rsp.state != SEQ_RUNNING)) begin
            fail[ERR_SWEEP] = 1'b1;
          end else begin
            write_go   = wdata[SEARCH_GO];
            write_stop = wdata[SEARCH_STOP];
          end
        end
        default: begin
          write_counter     = counter_hit;
          fail[ERR_ADDRESS] = !counter_hit;
        end
      endcase
    end else begin
      unique case (req.offset)
        OFFSET_EXCITATION: rdata[0] = status.excite_written;
        OFFSET_EXCITATION_STATUS: begin
          rdata[0]               = status.excite_now;
          rdata[EXCITATION_HELD] = status.excite_held;
        end
        OFFSET_PLAN_NEXT: rdata[0] = plan_next.enable;
        OFFSET_PLAN_NEXT_SEED: rdata = plan_next.seed;
        OFFSET_PLAN_ACTIVE: rdata[0] = status.plan_active.enable;
        OFFSET_PLAN_ACTIVE_SEED: rdata = status.plan_active.seed;
        OFFSET_TIME: rdata = result_time;
        OFFSET_PEAK: rdata = APB_DATA_BITS'(result_peak);
        OFFSET_POWER_LO: rdata = result_power[APB_DATA_BITS-1:0];
        OFFSET_POWER_HI: rdata = APB_DATA_BITS'(result_power[APB_DATA_BITS+:POWER_HIGH_BITS]);
        OFFSET_DAC_SATS: rdata = APB_DATA_BITS'(result_dac_sats);
        OFFSET_CSUM_SATS: rdata = APB_DATA_BITS'(result_csum_sats);
        OFFSET_MAX_PEAK: rdata = APB_DATA_BITS'(max_peak);
        OFFSET_LIMIT: rdata = APB_DATA_BITS'(limit);
        OFFSET_CREST_STATUS: rdata[STATUS_OVER] = over_status;
        OFFSET_SEARCH_COUNT: rdata = APB_DATA_BITS'(search_count);
        OFFSET_SEARCH_BASE: rdata = search_base;
        OFFSET_SEARCH_CONTROL: rdata = '0;
        OFFSET_SEARCH_STATUS: begin
          rdata[SEARCH_RUNNING] = status.search.running;
          rdata[SEARCH_DONE] = status.search.done;
          rdata[SEARCH_ENDED] = status.search.ended;
          rdata[SEARCH_MEASURED_LSB+:SEARCH_COUNT_BITS] = status.search.measured;
          rdata[SEARCH_BEST_LSB+:SEARCH_INDEX_BITS] = status.search.best_index;
        end
        OFFSET_BEST_SEED: rdata = status.search.best_seed;
        OFFSET_BEST_PEAK: rdata = APB_DATA_BITS'(status.search.best_peak);
        OFFSET_BEST_SATS: rdata = APB_DATA_BITS'(status.search.best_sats);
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
      plan_next.enable <= 1'b0;
      plan_next.seed   <= SEED_INIT;
      limit            <= LIMIT_INIT;
      search_count     <= COUNT_INIT;
      search_base      <= SEED_INIT;
    end else if (write) begin
      if (write_plan) begin
        plan_next.enable <= wdata[0];
      end
      if (write_seed) begin
        plan_next.seed <= wdata;
      end
      if (write_limit) begin
        limit <= wdata[CREST_PEAK_BITS-1:0];
      end
      if (write_count) begin
        search_count <= wdata[SEARCH_COUNT_BITS-1:0];
      end
      if (write_base) begin
        search_base <= wdata;
      end
    end
  end

  // Take the meter's results at each report
  // A write in the report's cycle takes effect with it, so the report meets the limit before the
  // write and a clearing write leaves the report's value.
  assign over = report.report && report.peak > limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_time      <= '0;
      result_peak      <= '0;
      result_power     <= '0;
      result_dac_sats  <= '0;
      result_csum_sats <= '0;
    end else if (report.report) begin
      result_time      <= report.time_lo;
      result_peak      <= report.peak;
      result_power     <= report.power;
      result_dac_sats  <= report.dac_sats;
      result_csum_sats <= report.csum_sats;
    end
  end

  // Keep the sticky peak and OVER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_peak    <= '0;
      over_status <= 1'b0;
    end else begin
      if (report.report && (write_max_peak && write || report.peak > max_peak)) begin
        max_peak <= report.peak;
      end else if (write_max_peak && write) begin
        max_peak <= '0;
      end

      if (over) begin
        over_status <= 1'b1;
      end else if (write_status && write && wdata[STATUS_OVER]) begin
        over_status <= 1'b0;
      end
    end
  end

  // Count reports and those over the limit
  assign counter_events[COUNTER_WINDOWS] = report.report;
  assign counter_events[COUNTER_OVERS]   = over;

  tbx_counters #(
      .COUNTERS(COUNTERS),
      .WIDTH   (APB_DATA_BITS)
  ) u_counters (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (write && write_counter),
      .select(counter_index),
      .events(counter_events),
      .value (counter_value)
  );

  // Hand the accepted requests on
  assign ctl.write_excite = write && write_excite;
  assign ctl.excite       = excite_e'(wdata[0]);
  assign ctl.plan_next    = plan_next;
  assign ctl.search_go    = write && write_go;
  assign ctl.search_stop  = write && write_stop;
  assign ctl.search_count = search_count;
  assign ctl.search_base  = search_base;

`ifndef SYNTHESIS
  logic checks_off;
  assign checks_off = !rst_n;

  a_settings_legal :
  assert property (@(posedge clk) disable iff (checks_off)
      plan_next.seed != '0 && search_count != '0
      && search_count <= SEARCH_COUNT_BITS'(SEARCH_MAX))
  else $error("tbx_crest_regs: plan seed of zero or candidate count out of range");

  a_rejected_unchanged :
  assert property (@(posedge clk) disable iff (checks_off) req.access && rsp.fail != '0 |=> $stable(
      {plan_next, limit, search_count, search_base}
  ))
  else $error("tbx_crest_regs: rejected write changed a register");

  a_go_legal :
  assert property (@(posedge clk) disable iff (checks_off)
      ctl.search_go |-> search_base != '0
      && {1'b0, search_base} + (SEED_BITS + 1)'(search_count) <= (SEED_BITS + 1)'(1) << SEED_BITS)
  else $error("tbx_crest_regs: GO accepted with a seed of zero among its candidates");

  a_sticky_at_least_last :
  assert property (@(posedge clk) disable iff (checks_off)
      report.report |=> max_peak >= result_peak)
  else $error("tbx_crest_regs: sticky peak below the last reported peak");
`endif

endmodule
