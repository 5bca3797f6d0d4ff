// Register file checks

module tbx_regs_sva
  import tbx_pkg::*;
#(
    parameter int unsigned TONES = 64,
    parameter int unsigned COUNTERS = 7,
    parameter int unsigned STATE_BITS = 1
) (
    input logic                           clk,
    input logic                           rst_n,
    input apb_req_t                       apb_req,
    input apb_rsp_t                       apb_rsp,
    input logic                           start,
    input logic                           stop,
    input time_rsp_t                      time_rsp,
    input logic                           host_write,
    input logic                           region_request,
    input logic                           track_request,
    input logic                           search_pass,
    input logic [STATE_BITS-1:0]          state,
    input logic [COUNTERS-1:0][31:0]      counter,
    input logic [COUNTERS-1:0]            event_bits
);

  // Longest wait of a table access, behind the clear pass and then a staging pass of the same bank
  localparam int unsigned WAIT_LIMIT = 2 * TONES - 1;

  // Longest wait of a region access, behind a drain and a tracking pass of the loop
  localparam int unsigned REGION_LIMIT = 3 * TONES / 2 + 32;

  // Longest wait of a capture region access, behind a drain
  localparam int unsigned CAPTURE_LIMIT = TONES / 2 + 32;

  logic                      access;
  logic                      table_space;
  logic                      region_space;
  logic                      capture_space;
  logic                      rejected_write;
  logic [COUNTERS-1:0][31:0] counted;

  assign access = apb_req.psel && apb_req.penable;
  assign table_space = apb_req.paddr[15:14] == 2'b10;
  assign region_space = apb_req.paddr[15:14] == 2'b11;
  assign capture_space = apb_req.paddr[15:14] == 2'b01;
  assign rejected_write = apb_rsp.pready && apb_rsp.pslverr && apb_req.pwrite;

  // Counters as the events alone leave them
  always_comb begin
    for (int index = 0; index < COUNTERS; index++) begin
      counted[index] = (event_bits[index] && counter[index] != '1) ? counter[index] + 1'b1
                                                                   : counter[index];
    end
  end

  a_no_response_unasked :
  assert property (@(posedge clk) apb_rsp.pready |-> access)
  else $error("pready without an access phase");

  a_error_with_ready :
  assert property (@(posedge clk) apb_rsp.pslverr |-> apb_rsp.pready)
  else $error("pslverr without pready");

  a_register_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !table_space && !region_space && !capture_space |-> apb_rsp.pready)
  else $error("register access at 0x%04h waited", apb_req.paddr);

  a_table_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && table_space |-> ##[0:WAIT_LIMIT] apb_rsp.pready)
  else $error("table access at 0x%04h waited over %0d cycles", apb_req.paddr, WAIT_LIMIT);

  a_region_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && region_space |-> ##[0:REGION_LIMIT] apb_rsp.pready)
  else $error("region access at 0x%04h waited over %0d cycles", apb_req.paddr, REGION_LIMIT);

  a_capture_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && capture_space |-> ##[0:CAPTURE_LIMIT] apb_rsp.pready)
  else $error("capture region access at 0x%04h waited over %0d cycles", apb_req.paddr,
              CAPTURE_LIMIT);

  a_rejected_no_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_rsp.pready && apb_rsp.pslverr |-> !region_request)
  else $error("rejected access reached the loop or the capture unit");

  a_rejected_no_command :
  assert property (@(posedge clk) disable iff (!rst_n) rejected_write |-> !start && !stop)
  else $error("rejected write issued a command");

  a_rejected_no_table_write :
  assert property (@(posedge clk) disable iff (!rst_n) rejected_write |-> !host_write)
  else $error("rejected write reached the tone table");

  // Leave out the search's pass of its best, as the loop's request
  // The best's pass starts in the cycle after the last report, with no landing and no write.
  a_rejected_keeps_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      rejected_write && !time_rsp.landed && !track_request && !search_pass
      |=> state == $past(state))
  else $error("rejected write changed a register");

  a_rejected_keeps_counters :
  assert property (@(posedge clk) disable iff (!rst_n)
      rejected_write && !time_rsp.landed |=> counter == $past(counted))
  else $error("rejected write changed an event counter");

  a_start_when_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> time_rsp.start_allowed)
  else $error("start issued while not allowed");

endmodule

bind tbx_regs tbx_regs_sva #(
    .TONES     (CFG.tones),
    .COUNTERS  (7),
    .STATE_BITS(2 * WINDOW_BITS + 5 + DELAY_BITS + HEADROOM_BITS + $bits(fe_cfg_t) + 64
                + $bits(track_mode_e) + $bits(track_cfg_t) + 1 + $bits(capture_cfg_t)
                + $bits(capture_tag_t))
) u_formal_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .apb_req   (apb_req),
    .apb_rsp   (apb_rsp),
    .start     (time_req.start),
    .stop      (time_req.stop),
    .time_rsp  (time_rsp),
    .host_write(host_en && host_we),
    .region_request(track_ctl.region_access || capture_ctl.region_access),
    .track_request(track_status.request),
    .search_pass(u_change.search_pass),
    .state     ({u_main.n_next, u_change.n_pending, u_change.pending, u_change.pending_swap,
                 u_change.pending_new_n, u_change.active_bank, u_change.stage_bank, u_main.delay,
                 change_rsp.headroom_written, change_rsp.fe_written, word0, u_main.count_high,
                 track_mode, track_cfg, change_rsp.track_written, capture_cfg,
                 change_rsp.capture_written}),
    .counter   ({u_main.u_counters.counter[6], u_main.u_counters.counter[5],
                 u_main.u_counters.counter[4], u_main.u_counters.counter[3],
                 u_main.u_counters.counter[2], u_main.u_counters.counter[1],
                 u_main.u_counters.counter[0]}),
    .event_bits(u_main.u_counters.event_bits)
);
