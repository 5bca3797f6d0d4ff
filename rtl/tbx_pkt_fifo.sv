// Frame store and stream output

module tbx_pkt_fifo
  import tbx_pkg::*;
#(
    parameter int unsigned DEPTH = 51,
    parameter type rsp_t = axis_t,
    localparam int unsigned LEVEL_BITS = $clog2(DEPTH + 1),
    localparam int unsigned BEAT_INDEX_BITS = $clog2(DEPTH)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       wr_valid,
    input  logic [      AXIS_BITS-1:0] wr_data,
    input  logic [BEAT_INDEX_BITS-1:0] frame_final,
    output logic                       rd_go,
    output logic [     LEVEL_BITS-1:0] stored,
    output rsp_t                       axis,
    input  logic                       tready,
    output logic                       frame_event
);

  localparam int unsigned BANKS = 3;
  localparam int unsigned BANK_BITS = 2;
  localparam int unsigned BANK_ROWS = DEPTH / BANKS;
  localparam int unsigned ROW_BITS = (BANK_ROWS > 1) ? $clog2(BANK_ROWS) : 1;
  localparam int unsigned RAM_ROWS = BANK_ROWS - 1;
  localparam int unsigned RAM_ROW_BITS = (RAM_ROWS > 1) ? $clog2(RAM_ROWS) : 1;
  localparam logic [ROW_BITS-1:0] TOP_ROW = ROW_BITS'(BANK_ROWS - 1);
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned QUEUE_BITS = 2;

  typedef logic [AXIS_BITS-1:0] beat_t;

  // Beat position in the frame store, banks taken in turn
  typedef struct packed {
    logic [ROW_BITS-1:0]  row;
    logic [BANK_BITS-1:0] bank;
  } slot_t;

  localparam slot_t LAST_SLOT = '{row: ROW_BITS'(BANK_ROWS - 1), bank: BANK_BITS'(BANKS - 1)};

  // FIFO pointers and levels
  slot_t                       wr_slot_q;
  slot_t                       rd_slot_q;
  logic  [     LEVEL_BITS-1:0] stored_q;
  logic  [BEAT_INDEX_BITS-1:0] rd_beat_q;
  logic                        rd_final;
  logic                        rd_inflight_q;
  logic  [      BANK_BITS-1:0] rd_bank_q;
  logic                        rd_last_q;
  logic                        rd_top_q;
  logic                        wr_top;
  logic                        rd_top;
  beat_t                       bank_rdata    [      BANKS];
  beat_t                       top_row_q     [      BANKS];

  // Output queue and register
  beat_t                       queue_data_q  [QUEUE_DEPTH];
  logic                        queue_last_q  [QUEUE_DEPTH];
  logic  [     QUEUE_BITS-1:0] queue_head_q;
  logic  [     QUEUE_BITS-1:0] queue_tail_q;
  logic  [     QUEUE_BITS-1:0] queue_count_q;
  beat_t                       read_data;
  beat_t                       head_data;
  logic                        head_last;
  logic                        queue_push;
  logic                        queue_pop;
  logic                        out_valid_q;
  beat_t                       out_data_q;
  logic                        out_last_q;
  logic                        frame_event_q;

  // Advance a ring index
  function automatic logic [QUEUE_BITS-1:0] queue_next(logic [QUEUE_BITS-1:0] index);
    return (index == QUEUE_BITS'(QUEUE_DEPTH - 1)) ? '0 : index + 1'b1;
  endfunction

  function automatic slot_t slot_next(slot_t slot);
    slot_t next;
    next = slot;
    if (slot.bank == BANK_BITS'(BANKS - 1)) begin
      next.bank = '0;
      next.row  = (slot.row == LAST_SLOT.row) ? '0 : slot.row + 1'b1;
    end else begin
      next.bank = slot.bank + 1'b1;
    end
    return next;
  endfunction

  // Read when a beat is stored, the queue has space and the bank is free.
  // Writes never wait, because the beats of a frame come at most one per cycle and room for the
  // whole frame is reserved before it starts.
  assign rd_go = (stored_q != '0)
      && ((LEVEL_BITS'(queue_count_q) + LEVEL_BITS'(rd_inflight_q)) < LEVEL_BITS'(QUEUE_DEPTH))
      && !(wr_valid && (wr_slot_q.bank == rd_slot_q.bank));

  // Count the beats read of the frame in the store, which is the only frame there
  assign rd_final = rd_beat_q == frame_final;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_slot_q     <= '0;
      rd_slot_q     <= '0;
      stored_q      <= '0;
      rd_beat_q     <= '0;
      rd_inflight_q <= 1'b0;
      rd_bank_q     <= '0;
      rd_last_q     <= 1'b0;
      rd_top_q      <= 1'b0;
    end else begin
      if (wr_valid) begin
        wr_slot_q <= slot_next(wr_slot_q);
      end
      if (rd_go) begin
        rd_slot_q <= slot_next(rd_slot_q);
        rd_beat_q <= rd_final ? '0 : rd_beat_q + 1'b1;
      end
      stored_q      <= stored_q + LEVEL_BITS'(wr_valid) - LEVEL_BITS'(rd_go);
      rd_inflight_q <= rd_go;
      rd_bank_q     <= rd_slot_q.bank;
      rd_last_q     <= rd_final;
      rd_top_q      <= rd_top;
    end
  end

  assign stored = stored_q;

  // Store beats in three banks in turn, so that a write and a read rarely meet
  // The top row of each bank is kept in flops, so that the 257 rows of a bank at 1,024 tones
  // take one 256-row macro rather than a second one for a single row.
  assign wr_top = wr_slot_q.row == TOP_ROW;
  assign rd_top = rd_slot_q.row == TOP_ROW;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic                    write;
    logic                    read;
    logic [RAM_ROW_BITS-1:0] row;

    assign write = wr_valid && (wr_slot_q.bank == BANK_BITS'(bank));
    assign read  = rd_go && (rd_slot_q.bank == BANK_BITS'(bank));
    assign row   = write ? RAM_ROW_BITS'(wr_slot_q.row) : RAM_ROW_BITS'(rd_slot_q.row);

    always_ff @(posedge clk) begin
      if (write && wr_top) begin
        top_row_q[bank] <= wr_data;
      end
    end

    tbx_ram_sp #(
        .DEPTH(RAM_ROWS),
        .WIDTH(AXIS_BITS)
    ) u_ram (
        .clk  (clk),
        .en   ((write && !wr_top) || (read && !rd_top)),
        .we   (write),
        .addr (row),
        .wdata(wr_data),
        .rdata(bank_rdata[bank])
    );
  end

  // Check that the store fills the three banks evenly, with a RAM row below the top row
  if (BANK_ROWS * BANKS != DEPTH || BANK_ROWS < 2) begin : g_bank_check
    $error("tbx_pkt_fifo: %0d beats do not fill %0d banks", DEPTH, BANKS);
  end

  // Queue read beats behind the stream register
  assign queue_push = rd_inflight_q;
  assign queue_pop  = (queue_count_q != '0) && (!out_valid_q || tready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (queue_push) begin
        queue_tail_q <= queue_next(queue_tail_q);
      end
      if (queue_pop) begin
        queue_head_q <= queue_next(queue_head_q);
      end
      queue_count_q <= queue_count_q + QUEUE_BITS'(queue_push) - QUEUE_BITS'(queue_pop);
    end
  end

  // Select by compare, because the bank and queue counts are not powers of two
  always_comb begin
    read_data = rd_top_q ? top_row_q[0] : bank_rdata[0];
    for (int unsigned bank = 1; bank < BANKS; bank++) begin
      if (rd_bank_q == BANK_BITS'(bank)) begin
        read_data = rd_top_q ? top_row_q[bank] : bank_rdata[bank];
      end
    end
  end

  always_comb begin
    head_data = queue_data_q[0];
    head_last = queue_last_q[0];
    for (int unsigned entry = 1; entry < QUEUE_DEPTH; entry++) begin
      if (queue_head_q == QUEUE_BITS'(entry)) begin
        head_data = queue_data_q[entry];
        head_last = queue_last_q[entry];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_data_q[queue_tail_q] <= read_data;
      queue_last_q[queue_tail_q] <= rd_last_q;
    end
  end

  // Load the stream register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      out_last_q    <= 1'b0;
      frame_event_q <= 1'b0;
    end else begin
      if (!out_valid_q || tready) begin
        out_valid_q <= queue_pop;
      end
      if (queue_pop) begin
        out_last_q <= head_last;
      end
      frame_event_q <= out_valid_q && tready && out_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      out_data_q <= head_data;
    end
  end

  always_comb begin
    axis.tdata  = out_data_q;
    axis.tkeep  = '1;
    axis.tlast  = out_last_q;
    axis.tvalid = out_valid_q;
  end

  assign frame_event = frame_event_q;

`ifndef SYNTHESIS
  // Gate the checks through a net of their own, so that lint sees rst_n as asynchronous only
  logic checks_off;
  assign checks_off = !rst_n;

  a_no_overflow :
  assert property (@(posedge clk) disable iff (checks_off)
    wr_valid |-> stored_q < LEVEL_BITS'(DEPTH))
  else $error("tbx_pkt_fifo: FIFO overflow");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (checks_off) rd_go |-> stored_q != '0)
  else $error("tbx_pkt_fifo: FIFO underflow");

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (checks_off)
    queue_push |-> queue_count_q < QUEUE_BITS'(QUEUE_DEPTH))
  else $error("tbx_pkt_fifo: output queue overflow");

  a_frame_final_in_store :
  assert property (@(posedge clk) disable iff (checks_off)
    rd_go |-> 32'(frame_final) < DEPTH && rd_beat_q <= frame_final)
  else $error("tbx_pkt_fifo: beat %0d read past the frame end %0d", rd_beat_q, frame_final);
`endif

endmodule
