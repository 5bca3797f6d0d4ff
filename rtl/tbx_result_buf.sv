// Double-buffered result buffer

module tbx_result_buf
  import tbx_pkg::*;
#(
    parameter cfg_t CFG   = CFG_PRODUCT,
    parameter type  req_t = track_pair_t,
    parameter type  rsp_t = rec_t
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       drain_bank,
    input  req_t       pair,
    output logic       drain_active,
    output logic       drain_done,
    output logic       drain_saturated,
    input  logic       read_start,
    input  logic       read_bank,
    input  frame_hdr_t read_hdr,
    output logic       read_done,
    output rsp_t       rec
);

  localparam int unsigned TONES = CFG.tones;
  localparam int unsigned BANKS = 2;
  localparam int unsigned WORDS = TONES / 2;
  localparam int unsigned WORD_ADDR_BITS = $clog2(WORDS);
  localparam int unsigned TONE_BITS = $clog2(TONES);
  localparam int unsigned RESULT_BITS = $bits(track_result_t);
  localparam int unsigned WORD_BITS = 2 * RESULT_BITS;
  localparam logic [WORD_ADDR_BITS-1:0] LAST_WORD = WORD_ADDR_BITS'(WORDS - 1);
  localparam logic [TONE_BITS-1:0] LAST_TONE = TONE_BITS'(TONES - 1);

  typedef logic [WORD_ADDR_BITS-1:0] word_addr_t;
  typedef logic [TONE_BITS-1:0] tone_t;

  logic                          drain_bank_q;
  logic                          drain_first;
  logic                          drain_last;
  track_result_t                 drain_low;
  track_result_t                 drain_high;
  word_addr_t                    drain_addr;
  logic                          read_active;
  logic                          read_bank_q;
  tone_t                         read_tone;
  frame_hdr_t                    hdr;
  logic                          fetch_valid;
  logic                          fetch_bank;
  tone_t                         fetch_tone;
  track_result_t                 upper;
  track_result_t                 tone_result;
  logic                          ram_en       [BANKS];
  logic                          ram_we       [BANKS];
  word_addr_t                    ram_addr     [BANKS];
  logic          [WORD_BITS-1:0] ram_wdata;
  logic          [WORD_BITS-1:0] ram_rdata    [BANKS];
  logic          [WORD_BITS-1:0] fetched;
  logic                          rec_valid;
  logic                          rec_first;
  logic                          rec_last;
  frame_hdr_t                    rec_hdr;
  track_result_t                 rec_result;
  logic          [          7:0] rec_flags;

  // Take the pairs into a register before the banks
  // They arrive from another unit, so the bank inputs start from flops here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_active <= 1'b0;
      drain_bank_q <= 1'b0;
      drain_first  <= 1'b0;
      drain_last   <= 1'b0;
    end else begin
      drain_active <= pair.valid;
      drain_bank_q <= drain_bank;
      drain_first  <= pair.valid && pair.first;
      drain_last   <= pair.valid && pair.last;
    end
  end

  always_ff @(posedge clk) begin
    if (pair.valid) begin
      drain_low  <= pair.low;
      drain_high <= pair.high;
    end
  end

  // Write address, saturation of the window and the end of its pairs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_addr      <= '0;
      drain_done      <= 1'b0;
      drain_saturated <= 1'b0;
    end else begin
      drain_done <= drain_last;
      if (drain_active) begin
        drain_addr <= drain_last ? '0 : drain_addr + 1'b1;
        drain_saturated <= (drain_saturated && !drain_first) || drain_low.acc.sat
            || drain_high.acc.sat;
      end
    end
  end

  // Reader, one tone a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active <= 1'b0;
      read_bank_q <= 1'b0;
      read_tone   <= '0;
      read_done   <= 1'b0;
      fetch_valid <= 1'b0;
      fetch_bank  <= 1'b0;
      fetch_tone  <= '0;
    end else begin
      read_done <= read_active && (read_tone == LAST_TONE);
      if (read_start) begin
        read_active <= 1'b1;
        read_bank_q <= read_bank;
        read_tone   <= '0;
      end else if (read_active) begin
        read_tone <= read_tone + 1'b1;
        if (read_tone == LAST_TONE) begin
          read_active <= 1'b0;
        end
      end
      fetch_valid <= read_active;
      fetch_bank  <= read_bank_q;
      fetch_tone  <= read_tone;
    end
  end

  // Header held for the whole frame
  always_ff @(posedge clk) begin
    if (read_start) begin
      hdr <= read_hdr;
    end
  end

  // Bank ports
  assign ram_wdata = {drain_high, drain_low};

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic drain_here;
    logic read_here;

    assign drain_here  = drain_active && (drain_bank_q == 1'(b));
    assign read_here   = read_active && (read_bank_q == 1'(b)) && !read_tone[0];
    assign ram_en[b]   = drain_here || read_here;
    assign ram_we[b]   = drain_here;
    assign ram_addr[b] = drain_here ? drain_addr : read_tone[TONE_BITS-1:1];

    tbx_ram_sp #(
        .DEPTH(WORDS),
        .WIDTH(WORD_BITS)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en[b]),
        .we   (ram_we[b]),
        .addr (ram_addr[b]),
        .wdata(ram_wdata),
        .rdata(ram_rdata[b])
    );
  end

  // Even tones come from the RAM, odd tones from the held upper half
  assign fetched = ram_rdata[fetch_bank];
  assign tone_result = fetch_tone[0] ? upper : track_result_t'(fetched[RESULT_BITS-1:0]);

  always_ff @(posedge clk) begin
    if (fetch_valid && !fetch_tone[0]) begin
      upper <= track_result_t'(fetched[WORD_BITS-1:RESULT_BITS]);
    end
  end

  // Record register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid <= 1'b0;
      rec_first <= 1'b0;
      rec_last  <= 1'b0;
    end else begin
      rec_valid <= fetch_valid;
      rec_first <= fetch_valid && (fetch_tone == '0);
      rec_last  <= fetch_valid && (fetch_tone == LAST_TONE);
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_valid) begin
      rec_hdr    <= hdr;
      rec_result <= tone_result;
    end
  end

  assign rec_flags = (8'(rec_result.acc.sat) << FLAG_SATURATED)
      | (8'(rec_result.retune) << FLAG_RETUNE);

  assign rec = '{
          valid: rec_valid,
          first: rec_first,
          last: rec_last,
          hdr: rec_hdr,
          i: rec_result.acc.i,
          q: rec_result.acc.q,
          flags: rec_flags,
          offset: rec_result.offset,
          pulse: rec_result.pulse
      };

`ifndef SYNTHESIS
  a_drain_read_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_active && read_active |-> drain_bank_q != read_bank_q)
  else $error("drain and reader on the same bank");

  a_drain_first_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_active |-> drain_first == (drain_addr == '0))
  else $error("first pair written at address %0d", drain_addr);

  a_drain_last_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_active |-> drain_last == (drain_addr == LAST_WORD))
  else $error("last pair written at address %0d", drain_addr);

  a_drain_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) drain_active && !drain_last |=> drain_active)
  else $error("gap in the pairs of a window");

  a_drain_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_active && !drain_last |=> drain_bank_q == $past(drain_bank_q))
  else $error("bank changed within the pairs of a window");

  a_no_read_restart :
  assert property (@(posedge clk) disable iff (!rst_n) read_start |-> !read_active)
  else $error("read started while reading");

  a_records_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid && !rec_last |=> rec_valid)
  else $error("gap in the record stream");
`endif

endmodule
