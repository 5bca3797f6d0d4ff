// Descriptor FIFO proof harness

module tbx_desc_fifo_formal
  import tbx_pkg::*;
#(
    parameter int unsigned TAG_BITS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic [TAG_BITS-1:0] push_tag,
    input logic push_first,
    input logic pop,
    input logic watch
);

  localparam cfg_t CFG = CFG_BUILD;
  localparam int unsigned DEPTH = CFG.desc_depth;
  localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1);

  // Narrow descriptor, because the FIFO never looks inside one beyond its first bit
  typedef struct packed {
    logic [TAG_BITS-1:0] tag;
    logic                first;
  } entry_t;

  typedef struct packed {
    logic   push;
    entry_t desc;
  } entry_push_t;

  entry_push_t           push;
  entry_t                head;
  entry_t                next;
  logic                  next_first;
  logic [COUNT_BITS-1:0] count;
  logic                  started = 1'b0;
  logic [COUNT_BITS-1:0] level;
  logic                  armed;
  logic                  seen;
  entry_t                watched;
  logic [COUNT_BITS-1:0] ahead;

  assign push = '{push: push_valid, desc: '{tag: push_tag, first: push_first}};

  tbx_desc_fifo #(
      .CFG  (CFG),
      .req_t(entry_push_t),
      .rsp_t(entry_t)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (push),
      .pop       (pop),
      .head      (head),
      .next      (next),
      .next_first(next_first),
      .count     (count)
  );

  // Reset once at the start
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  // Keep the producer and consumer inside the fill level
  always_comb begin
    if (rst_n) begin
      assume (!pop || count != '0);
      assume (!push.push || pop || count != COUNT_BITS'(DEPTH));
    end
  end

  // Count entries independently
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level <= '0;
    end else begin
      level <= level + COUNT_BITS'(push.push) - COUNT_BITS'(pop);
    end
  end

  // Follow one entry, chosen by the solver, from push to pop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b0;
      seen  <= 1'b0;
      ahead <= '0;
    end else if (!armed && !seen && push.push && watch) begin
      armed <= 1'b1;
      ahead <= count - COUNT_BITS'(pop);
    end else if (armed && pop) begin
      if (ahead == '0) begin
        armed <= 1'b0;
        seen  <= 1'b1;
      end else begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!armed && !seen && push.push && watch) begin
      watched <= push.desc;
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      p_level : assert (count == level && count <= COUNT_BITS'(DEPTH));
      p_present : assert (!armed || ahead < count);
      p_order : assert (!(armed && ahead == '0) || head == watched);
      p_next : assert (!(armed && ahead == COUNT_BITS'(1)) || next == watched);
      p_next_first : assert (!(armed && ahead == COUNT_BITS'(1)) || next_first == watched.first);
    end
  end

endmodule
