// Known control outputs after reset

module tb_known_outputs (
    input logic        clk,
    input logic        active,
    input logic        pready,
    input logic        pslverr,
    input logic [31:0] prdata,
    input logic        axis_tvalid,
    input logic        axis_tlast,
    input logic [15:0] axis_tkeep
);

  int unknown_cycles = 0;
  int checked_cycles = 0;

  // Check every control output once the internal reset is released
  always @(negedge clk) begin
    if (active) begin
      checked_cycles++;
      if ($isunknown({pready, pslverr, axis_tvalid})
          || (axis_tvalid === 1'b1 && $isunknown({axis_tlast, axis_tkeep}))
          || (pready === 1'b1 && $isunknown(prdata))) begin
        unknown_cycles++;
        $error("tb_known_outputs: unknown control output: pready %b pslverr %b tvalid %b tlast %b tkeep %h",
               pready, pslverr, axis_tvalid, axis_tlast, axis_tkeep);
      end else if (checked_cycles == 1) begin
        $display("tb_known_outputs: control outputs known on the first cycle out of reset");
      end
    end
  end

  final $display("tb_known_outputs: %0d of %0d cycles with an unknown control output",
                 unknown_cycles, checked_cycles);

endmodule

bind tb_top tb_known_outputs known_outputs (
    .clk        (clk),
    .active     (active),
    .pready     (pready),
    .pslverr    (pslverr),
    .prdata     (prdata),
    .axis_tvalid(axis_tvalid),
    .axis_tlast (axis_tlast),
    .axis_tkeep (axis_tkeep)
);
