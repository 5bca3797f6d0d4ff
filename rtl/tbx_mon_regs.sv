// Quality monitor registers

module tbx_mon_regs
  import tbx_pkg::*;
#(
    parameter type req_t = page_req_t,
    parameter type rsp_t = page_rsp_t
) (
    input  logic        clk,
    input  logic        rst_n,
    input  req_t        req,
    output rsp_t        rsp,
    output mon_cfg_t    mon_cfg,
    input  mon_events_t mon_events
);

  // Page offsets
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_CONTROL = 7'h00;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_SETTINGS = 7'h04;
  localparam logic [PAGE_OFFSET_BITS-1:0] OFFSET_GLITCHES = 7'h08;

  // Fields
  localparam int unsigned CONTROL_ENABLE = 0;
  localparam int unsigned CONTROL_SUBSTITUTE = 1;
  localparam int unsigned SETTINGS_K_LSB = 0;
  localparam int unsigned SETTINGS_MEAN_SHIFT_LSB = 4;
  localparam int unsigned SETTINGS_VAR_SHIFT_LSB = 8;
  localparam int unsigned SETTINGS_WARMUP_LSB = 16;
  localparam int unsigned SETTINGS_RESTART_LSB = 24;
  localparam int unsigned FIELD_BITS = 4;
  localparam int unsigned COUNT_BITS = 8;
  localparam int unsigned COUNTER_BITS = 32;

  // Reset values
  localparam logic [FIELD_BITS-1:0] K_INIT = 4'd5;
  localparam logic [FIELD_BITS-1:0] MEAN_SHIFT_INIT = 4'd4;
  localparam logic [FIELD_BITS-1:0] VAR_SHIFT_INIT = 4'd4;
  localparam logic [COUNT_BITS-1:0] WARMUP_INIT = 8'd64;
  localparam logic [COUNT_BITS-1:0] RESTART_INIT = 8'd8;

  logic                         write;
  logic                         settings_legal;
  logic                         write_control;
  logic                         write_settings;
  logic                         write_glitches;
  logic     [APB_DATA_BITS-1:0] settings_word;
  logic     [ COUNTER_BITS-1:0] glitch_count;
  mon_cfg_t                     cfg_q;

  assign write = req.access && req.write;
  assign settings_legal = (req.wdata[SETTINGS_K_LSB+:FIELD_BITS] != '0)
      && (req.wdata[SETTINGS_WARMUP_LSB+:COUNT_BITS] != '0);

  assign settings_word = {
    cfg_q.restart, cfg_q.warmup, 4'd0, cfg_q.var_shift, cfg_q.mean_shift, cfg_q.k
  };

  // Answer the access
  always_comb begin
    rsp.rdata      = '0;
    rsp.fail       = '0;
    write_control  = 1'b0;
    write_settings = 1'b0;
    write_glitches = 1'b0;
    if (req.access) begin
      unique case (req.offset)
        OFFSET_CONTROL: begin
          rsp.rdata[CONTROL_ENABLE] = cfg_q.enable;
          rsp.rdata[CONTROL_SUBSTITUTE] = cfg_q.substitute;
          write_control = write;
        end
        OFFSET_SETTINGS: begin
          rsp.rdata = settings_word;
          if (write && !settings_legal) begin
            rsp.fail[ERR_VALUE] = 1'b1;
          end else begin
            write_settings = write;
          end
        end
        OFFSET_GLITCHES: begin
          rsp.rdata = glitch_count;
          write_glitches = write;
        end
        default: rsp.fail[ERR_ADDRESS] = 1'b1;
      endcase
    end
  end

  // Write the settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q.enable     <= 1'b0;
      cfg_q.substitute <= 1'b0;
      cfg_q.k          <= K_INIT;
      cfg_q.mean_shift <= MEAN_SHIFT_INIT;
      cfg_q.var_shift  <= VAR_SHIFT_INIT;
      cfg_q.warmup     <= WARMUP_INIT;
      cfg_q.restart    <= RESTART_INIT;
    end else begin
      if (write_control) begin
        cfg_q.enable     <= req.wdata[CONTROL_ENABLE];
        cfg_q.substitute <= req.wdata[CONTROL_SUBSTITUTE];
      end
      if (write_settings) begin
        cfg_q.k          <= req.wdata[SETTINGS_K_LSB+:FIELD_BITS];
        cfg_q.mean_shift <= req.wdata[SETTINGS_MEAN_SHIFT_LSB+:FIELD_BITS];
        cfg_q.var_shift  <= req.wdata[SETTINGS_VAR_SHIFT_LSB+:FIELD_BITS];
        cfg_q.warmup     <= req.wdata[SETTINGS_WARMUP_LSB+:COUNT_BITS];
        cfg_q.restart    <= req.wdata[SETTINGS_RESTART_LSB+:COUNT_BITS];
      end
    end
  end

  assign mon_cfg = cfg_q;

  // Count glitches
  tbx_counters #(
      .COUNTERS(1),
      .WIDTH   (COUNTER_BITS)
  ) u_counters (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (write_glitches),
      .select(1'b0),
      .events(mon_events.glitch),
      .value (glitch_count)
  );

`ifndef SYNTHESIS
  logic checks_off;
  assign checks_off = !rst_n;

  a_settings_legal :
  assert property (@(posedge clk) disable iff (checks_off) cfg_q.k != '0 && cfg_q.warmup != '0)
  else $error("tbx_mon_regs: k or warm-up length is zero");

  a_rejected_unchanged :
  assert property (@(posedge clk) disable iff (checks_off) req.access && rsp.fail != '0 |=> $stable(
      cfg_q
  ))
  else $error("tbx_mon_regs: rejected write changed the settings");
`endif

endmodule
