// Package clamp alone

module m04_clamp
  import tbx_pkg::*;
(
    input  wide_sample_t                   value,
    output logic signed [SAMPLE_BITS-1:0] result
);

  assign result = clamp(value);

endmodule
