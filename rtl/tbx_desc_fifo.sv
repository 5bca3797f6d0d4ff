// Window descriptor FIFO

module tbx_desc_fifo
  import tbx_pkg::*;
#(
    parameter cfg_t CFG   = CFG_PRODUCT,
    parameter type  req_t = desc_push_t,
    parameter type  rsp_t = desc_t
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  req_t                                  push,
    input  logic                                  pop,
    output rsp_t                                  head,
    output rsp_t                                  next,
    output logic                                  next_first,
    output logic [$clog2(CFG.desc_depth + 1)-1:0] count
);

  localparam int unsigned DEPTH = CFG.desc_depth;
  localparam int unsigned POINTER_BITS = $clog2(DEPTH);
  localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1);
  localparam logic [POINTER_BITS-1:0] LAST_SLOT = POINTER_BITS'(DEPTH - 1);
  localparam logic [COUNT_BITS-1:0] FULL = COUNT_BITS'(DEPTH);

  rsp_t                    slot          [DEPTH];
  logic [POINTER_BITS-1:0] write_pointer;
  logic [POINTER_BITS-1:0] read_pointer;
  logic [POINTER_BITS-1:0] read_after;

  function automatic logic [POINTER_BITS-1:0] advance(logic [POINTER_BITS-1:0] pointer);
    return (pointer == LAST_SLOT) ? '0 : pointer + 1'b1;
  endfunction

  // Pointers and fill level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      count         <= '0;
    end else begin
      if (push.push) begin
        write_pointer <= advance(write_pointer);
      end
      if (pop) begin
        read_pointer <= advance(read_pointer);
      end
      if (push.push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push.push) begin
        count <= count - 1'b1;
      end
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (push.push) begin
      slot[write_pointer] <= push.desc;
    end
  end

  // Head, and the entry behind it, which is valid while two or more are held
  assign read_after = advance(read_pointer);
  assign head = slot[read_pointer];
  assign next = slot[read_after];
  assign next_first = (count > COUNT_BITS'(1)) && slot[read_after].first;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push.push && !pop |-> count != FULL)
  else $error("descriptor FIFO overflow");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0)
  else $error("descriptor FIFO underflow");
`endif

endmodule
