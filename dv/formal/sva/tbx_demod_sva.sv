// Result hand-off checks

module tbx_demod_sva
  import tbx_pkg::*;
#(
    parameter int unsigned TONES = 64
) (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] bank_read,
    input logic [1:0] bank_fill,
    input logic [1:0] bank_free,
    input logic       wait_bank,
    input logic       fill_bank,
    input logic       finish_step,
    input logic       frame_ready,
    input logic       frame_take,
    input logic       drain_active,
    input logic       drain_bank,
    input logic       drain_done,
    input logic       read_active,
    input logic       read_bank,
    input logic       read_done,
    input rec_t       rec
);

  localparam int unsigned TONE_BITS = $clog2(TONES);

  logic [1:0]           drained;
  logic                 streaming;
  logic [TONE_BITS-1:0] records;

  // Banks whose drain has completed since their last finish
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (finish_step && fill_bank == 1'(bank)) begin
          drained[bank] <= 1'b0;
        end else if (drain_done && drain_bank == 1'(bank)) begin
          drained[bank] <= 1'b1;
        end
      end
    end
  end

  // Records of the frame taken last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streaming <= 1'b0;
      records   <= '0;
    end else begin
      if (frame_take && frame_ready) begin
        streaming <= 1'b1;
      end else if (rec.valid && rec.last) begin
        streaming <= 1'b0;
      end
      if (rec.valid) begin
        records <= records + 1'b1;
      end
    end
  end

  a_drain_read_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_active && read_active |-> drain_bank != read_bank)
  else $error("drain and reader on bank %0d", drain_bank);

  a_drain_owns_bank :
  assert property (@(posedge clk) disable iff (!rst_n) drain_active |-> bank_fill[drain_bank])
  else $error("drain writes bank %0d, which is not filling", drain_bank);

  a_read_owns_bank :
  assert property (@(posedge clk) disable iff (!rst_n) read_active |-> bank_read[read_bank])
  else $error("reader on bank %0d, which is not taken", read_bank);

  a_offer_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) frame_ready |-> drained[wait_bank])
  else $error("frame offered from bank %0d before its drain completed", wait_bank);

  a_finish_finds_bank :
  assert property (@(posedge clk) disable iff (!rst_n) finish_step |-> bank_free != '0)
  else $error("window finished with no free bank");

  a_read_kept_0 :
  assert property (@(posedge clk) disable iff (!rst_n) bank_read[0] && !read_done |=> bank_read[0])
  else $error("taken frame in bank 0 dropped");

  a_read_kept_1 :
  assert property (@(posedge clk) disable iff (!rst_n) bank_read[1] && !read_done |=> bank_read[1])
  else $error("taken frame in bank 1 dropped");

  a_records_taken :
  assert property (@(posedge clk) disable iff (!rst_n) rec.valid |-> streaming)
  else $error("record outside a taken frame");

  a_records_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec.valid |-> rec.first == (records == '0) && rec.last == (records == TONE_BITS'(TONES - 1)))
  else $error("record %0d carries the wrong first or last marker", records);

endmodule

bind tbx_demod tbx_demod_sva #(
    .TONES(CFG.tones)
) u_formal_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .bank_read   ({bank_state[1] == BANK_READ, bank_state[0] == BANK_READ}),
    .bank_fill   ({bank_state[1] == BANK_FILL, bank_state[0] == BANK_FILL}),
    .bank_free   ({bank_state[1] == BANK_FREE, bank_state[0] == BANK_FREE}),
    .wait_bank   (wait_bank),
    .fill_bank   (fill_bank),
    .finish_step (finish_step),
    .frame_ready (frame_ready),
    .frame_take  (frame_take),
    .drain_active(drain_active),
    .drain_bank  (u_result_buf.drain_bank_q),
    .drain_done  (drain_done),
    .read_active (u_result_buf.read_active),
    .read_bank   (u_result_buf.read_bank_q),
    .read_done   (read_done),
    .rec         (rec)
);
