# The transform with the parameters of both of its instances, in tbx_synth and in tbx_anly. CFG
# only names the build and is not read, so both builds use these two sets.
# The wrapper below follows the read line of each side, in the text that read_slang takes after <<EOT.

[gold]
read_slang gold/rtl/tbx_pkg.sv gold/rtl/tbx_proto_pkg.sv gold/rtl/tbx_fft16.sv <<EOT

[gate]
read_slang gate/rtl/tbx_pkg.sv gate/rtl/tbx_proto_pkg.sv gate/rtl/tbx_fft16.sv <<EOT

[script]
module tbx_fft16_uses (
    input  logic                    clk,
    input  logic                    rst_n,
    input  tbx_pkg::tick_t          tick,
    input  logic             [ 1:0] in_valid,
    input  logic signed      [17:0] in_re     [16],
    input  logic signed      [17:0] in_im     [16],
    output logic             [ 1:0] out_valid,
    output logic signed      [22:0] out_re    [2][16],
    output logic signed      [22:0] out_im    [2][16]
);
  import tbx_pkg::*;
  import tbx_proto_pkg::*;

  // Widths as tbx_synth and tbx_anly derive them
  localparam int unsigned SYNTH_IN_BITS = SAMPLE_BITS + 1;
  localparam int unsigned ANLY_IN_BITS = SAMPLE_BITS + PROTO_BITS + 1 - 15;

  logic signed [SYNTH_IN_BITS-1:0] synth_re[16];
  logic signed [SYNTH_IN_BITS-1:0] synth_im[16];
  logic signed [SYNTH_IN_BITS+4:0] synth_out_re[16];
  logic signed [SYNTH_IN_BITS+4:0] synth_out_im[16];

  for (genvar p = 0; p < 16; p++) begin : g_point
    assign synth_re[p] = in_re[p][SYNTH_IN_BITS-1:0];
    assign synth_im[p] = in_im[p][SYNTH_IN_BITS-1:0];
    assign out_re[0][p] = 23'(synth_out_re[p]);
    assign out_im[0][p] = 23'(synth_out_im[p]);
  end

  tbx_fft16 #(.CFG(CFG_BUILD), .IN_BITS(SYNTH_IN_BITS), .OUT_BITS(SYNTH_IN_BITS + 5), .TICK_DELAY(1))
      u_synth (.clk(clk), .rst_n(rst_n), .tick(tick), .in_valid(in_valid[0]), .in_re(synth_re),
               .in_im(synth_im), .out_valid(out_valid[0]), .out_re(synth_out_re), .out_im(synth_out_im));
  tbx_fft16 #(.CFG(CFG_BUILD), .IN_BITS(ANLY_IN_BITS), .OUT_BITS(ANLY_IN_BITS + 5), .TICK_DELAY(11))
      u_anly (.clk(clk), .rst_n(rst_n), .tick(tick), .in_valid(in_valid[1]), .in_re(in_re), .in_im(in_im),
              .out_valid(out_valid[1]), .out_re(out_re[1]), .out_im(out_im[1]));
endmodule
EOT
prep -top tbx_fft16_uses

[strategy sat]
use sat
depth 2
