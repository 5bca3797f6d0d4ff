// Descriptor FIFO checks

module tbx_desc_fifo_sva #(
    parameter int unsigned DEPTH = 4,
    parameter type entry_t = logic
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           push,
    input entry_t                         push_entry,
    input logic                           pop,
    input entry_t                         head,
    input entry_t                         next,
    input logic                           next_first,
    input logic [$clog2(DEPTH + 1)-1:0]   count
);

  localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1);
  localparam int unsigned POINTER_BITS = $clog2(DEPTH);

  entry_t                  model      [DEPTH];
  logic [POINTER_BITS-1:0] model_read;
  logic [POINTER_BITS-1:0] model_write;
  logic [COUNT_BITS-1:0]   level;
  entry_t                  expected_head;
  entry_t                  expected_next;

  function automatic logic [POINTER_BITS-1:0] advance(logic [POINTER_BITS-1:0] pointer);
    return (pointer == POINTER_BITS'(DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  // Keep a reference copy of every entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_read  <= '0;
      model_write <= '0;
      level       <= '0;
    end else begin
      if (push) begin
        model[model_write] <= push_entry;
        model_write        <= advance(model_write);
      end
      if (pop) begin
        model_read <= advance(model_read);
      end
      level <= level + COUNT_BITS'(push) - COUNT_BITS'(pop);
    end
  end

  assign expected_head = model[model_read];
  assign expected_next = model[advance(model_read)];

  a_level :
  assert property (@(posedge clk) disable iff (!rst_n) count == level && count <= COUNT_BITS'(DEPTH))
  else $error("descriptor FIFO holds %0d entries, %0d pushed and not popped", count, level);

  a_present :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> level != '0)
  else $error("descriptor FIFO popped with nothing pushed");

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head == expected_head)
  else $error("descriptor FIFO head out of order");

  a_next :
  assert property (@(posedge clk) disable iff (!rst_n) level > COUNT_BITS'(1) |-> next == expected_next)
  else $error("descriptor FIFO next does not match the entry behind the head");

  a_next_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      level > COUNT_BITS'(1) |-> next_first == expected_next.first)
  else $error("descriptor FIFO next_first does not match the entry behind the head");

endmodule

bind tbx_desc_fifo tbx_desc_fifo_sva #(
    .DEPTH  (CFG.desc_depth),
    .entry_t(rsp_t)
) u_formal_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push.push),
    .push_entry(push.desc),
    .pop       (pop),
    .head      (head),
    .next      (next),
    .next_first(next_first),
    .count     (count)
);
