// Cover points

module tb_cover (
  input logic       clk,
  input logic       active,
  input logic       psel,
  input logic       penable,
  input logic       pready,
  input logic       pslverr,
  input logic [3:0] adc_ovr,
  input logic       axis_tvalid,
  input logic       axis_tready,
  input logic       axis_tlast,
  input logic       frame_strobe,
  input logic [7:0] frame_flags
);

  default clocking @(posedge clk); endclocking
  default disable iff (!active);

  // APB
  cover property (psel && penable && pready && pslverr);
  cover property (psel && penable && !pready);
  cover property (psel && penable && !pready ##1 psel && penable && pready);

  // Converter
  cover property (adc_ovr != 4'h0);
  cover property (adc_ovr[3]);

  // Stream
  cover property (axis_tvalid && !axis_tready);
  cover property (axis_tvalid && !axis_tready ##1 axis_tvalid && axis_tready && axis_tlast);
  cover property (axis_tvalid && !axis_tready [*100]);

  // Window flags
  cover property (frame_strobe && frame_flags[0]);
  cover property (frame_strobe && frame_flags[1]);
  cover property (frame_strobe && frame_flags[2]);
  cover property (frame_strobe && frame_flags == 8'h0);

endmodule
