// Reference delay line

module tbx_refdelay
  import tbx_pkg::*;
#(
    parameter cfg_t CFG   = CFG_PRODUCT,
    parameter type  req_t = logic,
    parameter type  rsp_t = logic
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  cs_first,
    input  logic [DELAY_BITS-1:0] delay,
    input  logic                  delay_wr,
    input  req_t                  wdata,
    output rsp_t                  refs
);

  localparam int unsigned DEPTH = CFG.delay_depth;
  localparam int unsigned WIDTH = $bits(req_t);
  localparam int unsigned ADDR_BITS = $clog2(DEPTH);
  localparam int unsigned FILL_BITS = DELAY_BITS;
  // An entry is written LAT_TONE channel samples after its generator index and read one channel
  // sample before it is presented.
  localparam int unsigned READ_LEAD = LAT_TONE + 1;

  logic      [ADDR_BITS-1:0] pointer;
  logic      [ADDR_BITS-1:0] pointer_next;
  logic      [ADDR_BITS-1:0] span;
  logic      [ADDR_BITS-1:0] ram_addr;
  logic                      ram_write;
  logic                      ram_read_q;
  logic      [    WIDTH-1:0] ram_rdata;
  logic      [FILL_BITS-1:0] fill;
  logic                      filled;
  rsp_t                      rdata;
  rsp_t                      data_q;
  sideband_t                 sideband_q;

  // Form the addresses
  assign span         = ADDR_BITS'(delay - DELAY_BITS'(READ_LEAD));
  assign pointer_next = pointer + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pointer <= '0;
    else if (!cs_first) pointer <= pointer_next;
  end

  // Register the RAM controls for the next cycle, so that the macro pins see flops only.
  // A first cycle is followed by a write at the pointer, a second cycle by the read for the next
  // channel sample.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_write  <= 1'b0;
      ram_addr   <= '0;
      ram_read_q <= 1'b0;
    end else begin
      ram_write  <= cs_first;
      ram_addr   <= cs_first ? pointer : pointer_next - span;
      ram_read_q <= !ram_write;
    end
  end

  tbx_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .en   (1'b1),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(wdata),
      .rdata(ram_rdata)
  );

  assign rdata = rsp_t'(ram_rdata);

  // Count entries written since reset or the last delay write
  // The pointer steps are counted, not the writes, because a counter load that shortens a channel
  // sample writes one entry twice.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill <= '0;
    else if (delay_wr) fill <= '0;
    else if (!cs_first && (fill != '1)) fill <= fill + 1'b1;
  end

  assign filled = (fill >= FILL_BITS'(span)) && !delay_wr;

  // Register the output in the cycle after a read
  // That is the second cycle of a channel sample, but a counter load that shortens one writes in two
  // cycles in a row. The macro output after a write is undefined, so the word read before the load
  // is kept until the next read.
  always_ff @(posedge clk) begin
    if (ram_read_q) data_q <= rdata;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sideband_q <= '0;
    else if (ram_read_q) sideband_q <= filled ? rdata.sideband : '0;
  end

  always_comb begin
    refs          = data_q;
    refs.sideband = sideband_q;
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the asynchronous reset on purpose to stay quiet during reset.
  if (DEPTH != DELAY_MAX + 1) begin : g_depth_check
    $error("reference delay depth must be %0d", DELAY_MAX + 1);
  end

  a_delay_range :
  assert property (@(posedge clk) disable iff (!rst_n) delay >= DELAY_BITS'(DELAY_MIN))
  else $error("reference delay %0d below %0d", delay, DELAY_MIN);

  a_sideband_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(refs.sideband))
  else $error("reference sideband unknown");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
