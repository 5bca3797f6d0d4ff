# The clamp is a package function that both the front end and the analysis bank call, so a
# wrapper that the script writes holds both units side by side on separate inputs.

[gold]
write_file gold/clamp_top.sv <<EOT
module clamp_top
import tbx_pkg::*;
(
input logic clk,
input logic rst_n,
input tick_t tick,
input fe_cfg_t cfg,
input conv_word_t adc,
input logic [SAMPLES_PER_CYCLE-1:0] adc_ovr,
input conv_word_t loopback,
input fe_out_t fe_in,
output fe_out_t fe_out,
output fe_status_t status,
output logic ovr_event,
output anly_out_t anly_out
);
tbx_adcfe u_adcfe (.clk, .rst_n, .tick, .cfg, .adc, .adc_ovr, .loopback, .out(fe_out), .status, .ovr_event);
tbx_anly u_anly (.clk, .rst_n, .tick, .in(fe_in), .out(anly_out));
endmodule
EOT
read_slang -D TBX_SMALL gold/rtl/tbx_pkg.sv gold/rtl/tbx_proto_pkg.sv gold/rtl/tbx_fft16.sv gold/rtl/tbx_split_tree.sv gold/rtl/tbx_count_jump.sv gold/rtl/tbx_adcfe.sv gold/rtl/tbx_anly.sv gold/clamp_top.sv --top clamp_top
prep -top clamp_top

[gate]
write_file gate/clamp_top.sv <<EOT
module clamp_top
import tbx_pkg::*;
(
input logic clk,
input logic rst_n,
input tick_t tick,
input fe_cfg_t cfg,
input conv_word_t adc,
input logic [SAMPLES_PER_CYCLE-1:0] adc_ovr,
input conv_word_t loopback,
input fe_out_t fe_in,
output fe_out_t fe_out,
output fe_status_t status,
output logic ovr_event,
output anly_out_t anly_out
);
tbx_adcfe u_adcfe (.clk, .rst_n, .tick, .cfg, .adc, .adc_ovr, .loopback, .out(fe_out), .status, .ovr_event);
tbx_anly u_anly (.clk, .rst_n, .tick, .in(fe_in), .out(anly_out));
endmodule
EOT
read_slang -D TBX_SMALL gate/rtl/tbx_pkg.sv gate/rtl/tbx_proto_pkg.sv gate/rtl/tbx_fft16.sv gate/rtl/tbx_split_tree.sv gate/rtl/tbx_count_jump.sv gate/rtl/tbx_adcfe.sv gate/rtl/tbx_anly.sv gate/clamp_top.sv --top clamp_top
prep -top clamp_top

[strategy sat]
use sat
depth 2
