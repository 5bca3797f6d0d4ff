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
    input  pps_status_t                    pps_status,
    output track_ctl_t                     track_ctl,
    input  track_status_t                  track_status,
    output capture_ctl_t                   capture_ctl,
    input  capture_status_t                capture_status,
    input  event_status_t                  event_status,
    input  crest_report_t                  crest_report
);

  localparam int unsigned TONES = CFG.tones;
  localparam int unsigned TONE_BITS = $clog2(TONES);
  localparam int unsigned BANKS = 2;
  localparam int unsigned ENTRY_BITS = 2 * PHASE_BITS + AMP_BITS + 1;
  localparam int unsigned MAIN_OFFSET_BITS = 8;
  localparam int unsigned WORD1_ENABLE = 4;

  // Table addresses
  localparam logic [APB_ADDR_BITS-1:0] ADDR_TABLE = 16'h8000;
  localparam int unsigned TABLE_BANK_BIT = 13;
  localparam int unsigned TABLE_TONE_LSB = 3;
  localparam int unsigned TABLE_WORD_BIT = 2;
  localparam int unsigned TABLE_TONE_FIELD = TABLE_BANK_BIT - TABLE_TONE_LSB;

  // Unit register pages at 0x100 to 0x2FF, told apart by address bits [8:7]
  localparam int unsigned PAGE_SELECT_LSB = PAGE_OFFSET_BITS;
  localparam logic [1:0] PAGE_MON = 2'b10;
  localparam logic [1:0] PAGE_PPS = 2'b11;
  localparam logic [1:0] PAGE_TRACK = 2'b00;
  localparam logic [1:0] PAGE_CAPTURE = 2'b01;

  // Crest page at 0x300 to 0x37F
  localparam int unsigned CREST_PAGE_BITS = 3;
  localparam logic [CREST_PAGE_BITS-1:0] PAGE_CREST = 3'b110;

  // Per-tone tracking and capture regions
  localparam int unsigned REGION_BITS = 14;
  localparam int unsigned REGION_TONE_LSB = 4;
  localparam int unsigned REGION_WORD_LSB = 2;
  localparam int unsigned REGION_TONE_FIELD = REGION_BITS - REGION_TONE_LSB;

  // Units that answer an access, one select bit each
  localparam int unsigned SELECTS = 8;
  localparam int unsigned SELECT_MAIN = 0;
  localparam int unsigned SELECT_MON = 1;
  localparam int unsigned SELECT_PPS = 2;
  localparam int unsigned SELECT_TRACK = 3;
  localparam int unsigned SELECT_CAPTURE = 4;
  localparam int unsigned SELECT_TABLE = 5;
  localparam int unsigned SELECT_REGION = 6;
  localparam int unsigned SELECT_CREST = 7;

  // Main page interface
  typedef struct packed {
    logic                        access;
    logic                        write;
    logic [MAIN_OFFSET_BITS-1:0] offset;
    logic [APB_DATA_BITS-1:0]    wdata;
    logic                        load;
    logic [MAIN_OFFSET_BITS-1:0] next_offset;
  } main_req_t;

  typedef struct packed {
    logic                     start;
    logic                     stop;
    logic                     commit;
    logic                     swap;
    logic                     new_n;
    logic                     plan;
    logic                     write_error;
    logic                     sweep_go;
    logic                     sweep_stop;
    logic                     write_headroom;
    logic                     write_control;
    logic                     write_gain;
    logic                     write_phase;
    logic [WINDOW_BITS-1:0]   n_next;
    logic [DELAY_BITS-1:0]    delay;
    logic                     delay_wr;
    logic [SWEEP_BITS-1:0]    sweep_step;
    logic [SWEEP_BITS-1:0]    sweep_k;
    logic [SWEEP_BITS-1:0]    sweep_count;
    logic                     sweep_return;
  } main_ctl_t;

  // Change control interface
  typedef struct packed {
    logic                     complete;
    logic                     start;
    logic                     stop;
    logic                     commit;
    logic                     swap;
    logic                     new_n;
    logic                     plan;
    logic [WINDOW_BITS-1:0]   n_next;
    logic                     sweep_go;
    logic                     sweep_stop;
    logic [SWEEP_BITS-1:0]    sweep_step;
    logic [SWEEP_BITS-1:0]    sweep_k;
    logic [SWEEP_BITS-1:0]    sweep_count;
    logic                     sweep_return;
    logic                     write_headroom;
    logic                     write_control;
    logic                     write_gain;
    logic                     write_phase;
    logic                     write_return;
    logic                     write_setting;
    logic                     setting_on;
    logic                     write_capture;
    logic [APB_DATA_BITS-1:0] wdata;
    logic [DELAY_BITS-1:0]    delay;
    logic                     host_en;
    logic                     host_we;
    logic                     table_bank;
    logic [TONE_BITS-1:0]     table_tone;
    logic [ENTRY_BITS-1:0]    host_entry;
    crest_page_ctl_t          crest;
  } change_req_t;

  typedef struct packed {
    logic                     pending;
    logic                     pending_swap;
    logic                     pending_new_n;
    logic                     active_bank;
    logic [WINDOW_BITS-1:0]   n_pending;
    logic                     clear_busy;
    logic [BANKS-1:0]         bank_busy;
    logic                     read_idle;
    logic                     read_done;
    logic [ENTRY_BITS-1:0]    read_entry;
    logic                     stage_busy;
    logic                     settings_pending;
    logic [HEADROOM_BITS-1:0] headroom_written;
    fe_cfg_t                  fe_written;
    logic                     sweep_running;
    logic                     sweep_late;
    logic                     track_written;
    capture_tag_t             capture_written;
    logic                     off_pending;
    logic                     track_pass;
    logic                     loop_on;
    logic                     cancel;
    logic                     pass_read;
    logic [TONE_INDEX_BITS-1:0] pass_tone;
    excite_e                  excite_written;
    excite_e                  excite_now;
    logic                     excite_held;
    plan_t                    plan_active;
    search_rsp_t              search;
  } change_rsp_t;

  // Mode writes of the tracking page
  typedef struct packed {
    logic write_return;
    logic write_setting;
    logic setting_on;
  } track_page_ctl_t;

  // APB request fields
  logic                         psel_q;
  logic                         penable_q;
  logic                         pready_q;
  logic                         access;
  logic                         respond;
  logic                         idle;
  logic                         complete;
  logic     [APB_ADDR_BITS-1:0] address;
  logic                         write;
  logic     [APB_DATA_BITS-1:0] wdata;
  logic                         strobe_full;
  logic                         request_aligned;
  logic                         table_in_range;
  logic                         region_in_range;
  logic                         table_bank;
  logic     [    TONE_BITS-1:0] table_tone;
  logic                         table_word;
  logic                         region_track;
  logic                         region_done;
  logic     [APB_DATA_BITS-1:0] region_rdata;
  logic                         track_region_access;
  logic                         capture_region_access;

  // Decode of the next access
  logic                         next_strobe_fail;
  logic                         next_register_hit;
  logic                         next_page_hit;
  logic                         next_table_hit;
  logic                         next_region_hit;
  logic                         next_crest_hit;
  logic     [      SELECTS-1:0] next_select;
  logic     [      SELECTS-1:0] unit_select;
  logic     [      SELECTS-1:0] read_select;
  logic                         address_miss;
  logic                         address_fail;
  logic     [APB_DATA_BITS-1:0] table_rdata;

  // Pages and response
  main_req_t                    main_req;
  page_rsp_t                    main_rsp;
  main_ctl_t                    main_ctl;
  page_req_t                    mon_page_req;
  page_rsp_t                    mon_page_rsp;
  page_req_t                    pps_page_req;
  page_rsp_t                    pps_page_rsp;
  page_req_t                    track_page_req;
  page_rsp_t                    track_page_rsp;
  track_page_ctl_t              track_page_ctl;
  track_mode_e                  track_mode;
  track_cfg_t                   track_cfg;
  page_req_t                    capture_page_req;
  page_rsp_t                    capture_page_rsp;
  capture_cfg_t                 capture_cfg;
  logic                         write_capture;
  page_req_t                    crest_page_req;
  page_rsp_t                    crest_page_rsp;
  crest_page_ctl_t              crest_page_ctl;
  logic                         track_busy;
  logic                         ready;
  logic     [APB_DATA_BITS-1:0] rdata;
  logic     [   ERROR_BITS-1:0] fail;
  logic     [   ERROR_BITS-1:0] error_bits;

  // Tone table and changes
  logic     [APB_DATA_BITS-1:0] word0;
  logic                         write_word0;
  logic                         host_en;
  logic                         host_we;
  change_req_t                  change_req;
  change_rsp_t                  change_rsp;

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

  // Copy the access phase for the port gates and the request flops
  // The load enable of the request flops fans out to every decode flop, so it and the port gates
  // each take the access phase from flops of their own, loaded one cycle ahead from the bus and
  // pready. The enable is kept inverted to keep the copies apart in synthesis.
  always_ff @(posedge clk) begin
    respond <= apb_req.psel && !(apb_req.penable && apb_rsp.pready);
    idle    <= !apb_req.psel || (apb_req.penable && apb_rsp.pready);
  end

  // Decode the request as it arrives
  assign request_aligned = (apb_req.paddr[1:0] == 2'b00);

  if (TONE_BITS < TABLE_TONE_FIELD) begin : g_table_small
    assign table_in_range = (apb_req.paddr[TABLE_BANK_BIT-1:TABLE_TONE_LSB+TONE_BITS] == '0);
  end else begin : g_table_full
    assign table_in_range = 1'b1;
  end

  if (TONE_BITS < REGION_TONE_FIELD) begin : g_region_small
    assign region_in_range = (apb_req.paddr[REGION_BITS-1:REGION_TONE_LSB+TONE_BITS] == '0);
  end else begin : g_region_full
    assign region_in_range = 1'b1;
  end

  assign next_strobe_fail = apb_req.pwrite && (apb_req.pstrb != 4'hF);
  assign next_register_hit = (apb_req.paddr[APB_ADDR_BITS-1:8] == '0) && request_aligned;
  assign next_page_hit = (apb_req.paddr[APB_ADDR_BITS-1:10] == '0)
      && (apb_req.paddr[9] != apb_req.paddr[8]);
  assign next_table_hit = (apb_req.paddr[APB_ADDR_BITS-1:TABLE_BANK_BIT+1]
      == ADDR_TABLE[APB_ADDR_BITS-1:TABLE_BANK_BIT+1]) && request_aligned && table_in_range;
  assign next_region_hit = apb_req.paddr[REGION_BITS] && request_aligned && region_in_range;
  assign next_crest_hit = (apb_req.paddr[APB_ADDR_BITS-1:10] == '0)
      && (apb_req.paddr[PAGE_SELECT_LSB+:CREST_PAGE_BITS] == PAGE_CREST) && request_aligned;

  // Select the answering unit
  // The hits exclude each other, and a write with partial strobes selects nothing.
  always_comb begin
    next_select = '0;
    next_select[SELECT_MAIN] = next_register_hit;
    next_select[SELECT_MON] = next_page_hit && apb_req.paddr[PAGE_SELECT_LSB+:2] == PAGE_MON;
    next_select[SELECT_PPS] = next_page_hit && apb_req.paddr[PAGE_SELECT_LSB+:2] == PAGE_PPS;
    next_select[SELECT_TRACK] = next_page_hit
        && apb_req.paddr[PAGE_SELECT_LSB+:2] == PAGE_TRACK;
    next_select[SELECT_CAPTURE] = next_page_hit
        && apb_req.paddr[PAGE_SELECT_LSB+:2] == PAGE_CAPTURE;
    next_select[SELECT_TABLE] = next_table_hit;
    next_select[SELECT_REGION] = next_region_hit;
    next_select[SELECT_CREST] = next_crest_hit;
    if (next_strobe_fail) begin
      next_select = '0;
    end
  end

  // Capture the request and its decode outside the access phase
  // APB4 holds it from the setup phase until pready, so the access is decoded from these flops.
  // The unit selects are taken here too, which leaves the read path an AND-OR of live values
  // with flops.
  always_ff @(posedge clk) begin
    if (idle) begin
      address      <= apb_req.paddr;
      write        <= apb_req.pwrite;
      wdata        <= apb_req.pwdata;
      strobe_full  <= (apb_req.pstrb == 4'hF);
      unit_select  <= next_select;
      read_select  <= apb_req.pwrite ? '0 : next_select;
    end
  end

  // Decode the access
  assign table_bank = address[TABLE_BANK_BIT];
  assign table_tone = address[TABLE_TONE_LSB+:TONE_BITS];
  assign table_word = address[TABLE_WORD_BIT];

  // Tell the regions apart by address bit 15, both having bit 14 set
  assign region_track = address[APB_ADDR_BITS-1];
  assign region_done = region_track ? track_status.region_done : capture_status.region_done;
  assign region_rdata = region_track ? track_status.region_rdata : capture_status.region_rdata;

  // Count the loop as busy while its mode is on or it is still on
  assign track_busy = (track_mode != TRACK_OFF) || change_rsp.loop_on;

  // Answer the access
  // A write with partial strobes selects no unit, and the address rule rejects it, as it rejects
  // a region write above the second word.
  always_comb begin
    ready                 = 1'b1;
    write_word0           = 1'b0;
    host_en               = 1'b0;
    host_we               = 1'b0;
    track_region_access   = 1'b0;
    capture_region_access = 1'b0;
    fail                  = ({ERROR_BITS{unit_select[SELECT_MAIN]}} & main_rsp.fail)
        | ({ERROR_BITS{unit_select[SELECT_MON]}} & mon_page_rsp.fail)
        | ({ERROR_BITS{unit_select[SELECT_PPS]}} & pps_page_rsp.fail)
        | ({ERROR_BITS{unit_select[SELECT_TRACK]}} & track_page_rsp.fail)
        | ({ERROR_BITS{unit_select[SELECT_CAPTURE]}} & capture_page_rsp.fail)
        | ({ERROR_BITS{unit_select[SELECT_CREST]}} & crest_page_rsp.fail);

    if (unit_select[SELECT_TABLE] && write) begin
      if (table_bank == change_rsp.active_bank || change_rsp.pending_swap) begin
        fail[ERR_TABLE] = 1'b1;
      end else if (!table_word) begin
        write_word0 = 1'b1;
      end else begin
        ready   = !change_rsp.bank_busy[table_bank];
        host_en = access && ready;
        host_we = 1'b1;
      end
    end else if (unit_select[SELECT_TABLE]) begin
      ready   = change_rsp.read_done;
      host_en = access && change_rsp.read_idle && !change_rsp.bank_busy[table_bank];
    end else if (unit_select[SELECT_REGION] && !address_miss) begin
      ready                 = region_done;
      track_region_access   = access && region_track;
      capture_region_access = access && !region_track;
    end

    fail[ERR_ADDRESS] = address_fail;
  end

  // Apply the address rule of the selected unit
  assign address_miss = (unit_select == '0)
      || (unit_select[SELECT_REGION] && write && address[REGION_WORD_LSB+1]);

  assign address_fail = address_miss
      || (unit_select[SELECT_MAIN] && main_rsp.fail[ERR_ADDRESS])
      || (unit_select[SELECT_MON] && mon_page_rsp.fail[ERR_ADDRESS])
      || (unit_select[SELECT_PPS] && pps_page_rsp.fail[ERR_ADDRESS])
      || (unit_select[SELECT_TRACK] && track_page_rsp.fail[ERR_ADDRESS])
      || (unit_select[SELECT_CAPTURE] && capture_page_rsp.fail[ERR_ADDRESS])
      || (unit_select[SELECT_CREST] && crest_page_rsp.fail[ERR_ADDRESS]);

  // Combine the read data of the selected unit
  always_comb begin
    table_rdata = '0;
    if (table_word) begin
      table_rdata[AMP_BITS-1:0] = change_rsp.read_entry[2*PHASE_BITS+:AMP_BITS];
      table_rdata[WORD1_ENABLE] = change_rsp.read_entry[ENTRY_BITS-1];
    end else begin
      table_rdata = change_rsp.read_entry[APB_DATA_BITS-1:0];
    end
  end

  assign rdata = ({APB_DATA_BITS{read_select[SELECT_MAIN]}} & main_rsp.rdata)
      | ({APB_DATA_BITS{read_select[SELECT_MON]}} & mon_page_rsp.rdata)
      | ({APB_DATA_BITS{read_select[SELECT_PPS]}} & pps_page_rsp.rdata)
      | ({APB_DATA_BITS{read_select[SELECT_TRACK]}} & track_page_rsp.rdata)
      | ({APB_DATA_BITS{read_select[SELECT_CAPTURE]}} & capture_page_rsp.rdata)
      | ({APB_DATA_BITS{read_select[SELECT_TABLE]}} & table_rdata)
      | ({APB_DATA_BITS{read_select[SELECT_REGION]}} & region_rdata)
      | ({APB_DATA_BITS{read_select[SELECT_CREST]}} & crest_page_rsp.rdata);

  // Hold pready low through the synchronized reset
  // Every flop is in reset then anyway, so only the port needs the gate.
  assign complete = access && ready;

  assign apb_rsp.pready = respond && ready && rst_n;
  assign apb_rsp.pslverr = respond && ready && rst_n && (fail != '0);

  // Gate the read data by the address rule alone
  // No other rule rejects a read, and the other error bits are decoded from the write data.
  assign apb_rsp.prdata = (respond && ready && rst_n && !write && !address_fail) ? rdata : '0;

  // Update the error bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_bits <= '0;
    end else if (complete) begin
      if (main_ctl.write_error) begin
        error_bits <= error_bits & ~wdata[ERROR_BITS-1:0];
      end else begin
        error_bits <= error_bits | fail;
      end
    end
  end

  // Hold the first word of a table entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word0 <= '0;
    end else if (complete && write_word0) begin
      word0 <= wdata;
    end
  end

  // Register pages
  // A page sees the access only when the strobes are full, so it never writes on a rejected one.
  always_comb begin
    main_req.write      = write;
    main_req.offset     = address[MAIN_OFFSET_BITS-1:0];
    main_req.wdata      = wdata;
    main_req.access     = access && unit_select[SELECT_MAIN];
    main_req.load       = idle;
    main_req.next_offset = apb_req.paddr[MAIN_OFFSET_BITS-1:0];
    mon_page_req        = '0;
    mon_page_req.write  = write;
    mon_page_req.offset = address[PAGE_OFFSET_BITS-1:0];
    mon_page_req.wdata  = wdata;
    pps_page_req        = mon_page_req;
    track_page_req      = mon_page_req;
    capture_page_req    = mon_page_req;
    crest_page_req      = mon_page_req;
    mon_page_req.access = access && unit_select[SELECT_MON];
    pps_page_req.access = access && unit_select[SELECT_PPS];
    track_page_req.access = access && unit_select[SELECT_TRACK];
    capture_page_req.access = access && unit_select[SELECT_CAPTURE];
    crest_page_req.access = access && unit_select[SELECT_CREST];
  end

  tbx_main_regs #(
      .CFG     (CFG),
      .req_t   (main_req_t),
      .status_t(change_rsp_t),
      .ctl_t   (main_ctl_t)
  ) u_main (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (main_req),
      .rsp       (main_rsp),
      .status    (change_rsp),
      .time_rsp  (time_rsp),
      .fe_status (fe_status),
      .events    (events),
      .error_bits(error_bits),
      .track_busy(track_busy),
      .ctl       (main_ctl)
  );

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

  tbx_track_regs #(
      .req_t   (page_req_t),
      .rsp_t   (page_rsp_t),
      .status_t(change_rsp_t),
      .ctl_t   (track_page_ctl_t)
  ) u_track_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (track_page_req),
      .rsp         (track_page_rsp),
      .status      (change_rsp),
      .time_rsp    (time_rsp),
      .track_status(track_status),
      .mode        (track_mode),
      .cfg         (track_cfg),
      .ctl         (track_page_ctl)
  );

  tbx_capture_regs #(
      .req_t   (page_req_t),
      .rsp_t   (page_rsp_t),
      .status_t(change_rsp_t)
  ) u_capture_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .req           (capture_page_req),
      .rsp           (capture_page_rsp),
      .status        (change_rsp),
      .time_rsp      (time_rsp),
      .capture_status(capture_status),
      .event_status  (event_status),
      .cfg           (capture_cfg),
      .write_mode    (write_capture)
  );

  tbx_crest_regs #(
      .req_t   (page_req_t),
      .rsp_t   (page_rsp_t),
      .status_t(change_rsp_t)
  ) u_crest_regs (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (crest_page_req),
      .rsp       (crest_page_rsp),
      .status    (change_rsp),
      .time_rsp  (time_rsp),
      .track_busy(track_busy),
      .report    (crest_report),
      .ctl       (crest_page_ctl)
  );

  // Changes, held settings and the tone table
  assign change_req.complete       = complete;
  assign change_req.start          = main_ctl.start;
  assign change_req.stop           = main_ctl.stop;
  assign change_req.commit         = main_ctl.commit;
  assign change_req.swap           = main_ctl.swap;
  assign change_req.new_n          = main_ctl.new_n;
  assign change_req.plan           = main_ctl.plan;
  assign change_req.n_next         = main_ctl.n_next;
  assign change_req.sweep_go       = main_ctl.sweep_go;
  assign change_req.sweep_stop     = main_ctl.sweep_stop;
  assign change_req.sweep_step     = main_ctl.sweep_step;
  assign change_req.sweep_k        = main_ctl.sweep_k;
  assign change_req.sweep_count    = main_ctl.sweep_count;
  assign change_req.sweep_return   = main_ctl.sweep_return;
  assign change_req.write_headroom = main_ctl.write_headroom;
  assign change_req.write_control  = main_ctl.write_control;
  assign change_req.write_gain     = main_ctl.write_gain;
  assign change_req.write_phase    = main_ctl.write_phase;
  assign change_req.write_return   = track_page_ctl.write_return;
  assign change_req.write_setting  = track_page_ctl.write_setting;
  assign change_req.setting_on     = track_page_ctl.setting_on;
  assign change_req.write_capture  = write_capture;
  assign change_req.wdata          = wdata;
  assign change_req.delay          = main_ctl.delay;
  assign change_req.host_en        = host_en;
  assign change_req.host_we        = host_we;
  assign change_req.table_bank     = table_bank;
  assign change_req.table_tone     = table_tone;
  assign change_req.host_entry     = {wdata[WORD1_ENABLE], wdata[AMP_BITS-1:0], word0};
  assign change_req.crest          = crest_page_ctl;

  tbx_change #(
      .CFG  (CFG),
      .req_t(change_req_t),
      .rsp_t(change_rsp_t)
  ) u_change (
      .clk     (clk),
      .rst_n   (rst_n),
      .req     (change_req),
      .rsp     (change_rsp),
      .time_req(time_req),
      .time_rsp(time_rsp),
      .stage_wr(stage_wr),
      .headroom(headroom),
      .fe_cfg  (fe_cfg),
      .track_status(track_status),
      .crest_report(crest_report)
  );

  assign tone_cfg.n_pending = change_rsp.n_pending;
  assign tone_cfg.delay     = main_ctl.delay;
  assign tone_cfg.delay_wr  = main_ctl.delay_wr;
  assign tone_cfg.excite    = change_rsp.excite_now;

  // Drive the loop
  // A region access is held from its first access cycle to the cycle of region_done.
  assign track_ctl.mode          = track_mode;
  assign track_ctl.cfg           = track_cfg;
  assign track_ctl.hold          = change_rsp.pending;
  assign track_ctl.cancel        = change_rsp.cancel;
  assign track_ctl.pass_read     = change_rsp.pass_read;
  assign track_ctl.pass_tone     = change_rsp.pass_tone;
  assign track_ctl.region_access = track_region_access;
  assign track_ctl.region_write  = write;
  assign track_ctl.region_tone   = TONE_INDEX_BITS'(address[REGION_TONE_LSB+:TONE_BITS]);
  assign track_ctl.region_word   = address[REGION_WORD_LSB+:2];
  assign track_ctl.region_wdata  = wdata;

  // Drive the capture unit
  // Its region access is held in the same way.
  assign capture_ctl.cfg           = capture_cfg;
  assign capture_ctl.region_access = capture_region_access;
  assign capture_ctl.region_write  = write;
  assign capture_ctl.region_tone   = TONE_INDEX_BITS'(address[REGION_TONE_LSB+:TONE_BITS]);
  assign capture_ctl.region_word   = address[REGION_WORD_LSB+:2];
  assign capture_ctl.region_wdata  = wdata;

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

  a_read_address_only :
  assert property (@(posedge clk) disable iff (checks_off)
      (access && !write) |-> (fail & ~(ERROR_BITS'(1) << ERR_ADDRESS)) == '0)
  else $error("tbx_regs: read rejected by a rule other than the address rule");

  a_register_no_wait :
  assert property (@(posedge clk) disable iff (checks_off)
      (access && (unit_select[SELECT_CAPTURE:SELECT_MAIN] != '0 || unit_select[SELECT_CREST]))
      |-> ready)
  else $error("tbx_regs: register access waited");

  a_respond_copy :
  assert property (@(posedge clk) disable iff (checks_off) respond == access && idle == !access)
  else $error("tbx_regs: copy of the access phase differs");

  a_select_one :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(unit_select))
  else $error("tbx_regs: access selected two units");

  a_select_held :
  assert property (@(posedge clk) disable iff (checks_off)
      access |-> read_select == (write ? '0 : unit_select))
  else $error("tbx_regs: read select differs from the unit select");
`endif

endmodule
