# The estimate widens by one bit in the mutated package, so both copies sit in a wrapper with
# the release's 20-bit estimate ports. The wrapper sign-extends the estimate in and reports
# whether each estimate out is the sign extension of its low 20 bits, which holds trivially in
# the design. The signals whose width follows the estimate are left unmatched, and the deep
# strategy's induction covers the thirteen stages from the estimate in to the estimate out.

[gold]
write_file gold/track_tone_top.sv <<EOT
module track_tone_top
import tbx_pkg::*;
(
input logic clk,
input track_cfg_t cfg,
input logic measured,
input logic decided,
input logic window_track,
input logic retune_window,
input logic window_clean,
input acc_result_t acc_1,
input logic signed [TRACK_OFFSET_BITS-1:0] applied_3,
input logic signed [TRACK_OFFSET_BITS-1:0] decided_3,
input logic signed [19:0] estimate_3,
input logic [7:0] run_3,
input logic signed [ETA_BITS-1:0] eta_re_3,
input logic signed [ETA_BITS-1:0] eta_im_3,
input logic enable_3,
input logic pulse_10,
output logic retune_3,
output logic signed [MEASURE_BITS-1:0] target_8,
output logic outlier_11,
output logic reacquire_11,
output logic bound_hit_13,
output logic taken_13,
output logic signed [19:0] estimate_13,
output logic signed [TRACK_OFFSET_BITS-1:0] applied_16,
output logic signed [TRACK_OFFSET_BITS-1:0] decided_16,
output logic signed [19:0] estimate_16,
output logic [7:0] run_16,
output logic estimate_13_fits,
output logic estimate_16_fits
);
logic signed [TRACK_ESTIMATE_BITS-1:0] wide_3;
logic signed [TRACK_ESTIMATE_BITS-1:0] wide_13;
logic signed [TRACK_ESTIMATE_BITS-1:0] wide_16;
assign wide_3 = estimate_3;
assign estimate_13 = wide_13[19:0];
assign estimate_16 = wide_16[19:0];
assign estimate_13_fits = wide_13 == TRACK_ESTIMATE_BITS'(estimate_13);
assign estimate_16_fits = wide_16 == TRACK_ESTIMATE_BITS'(estimate_16);
tbx_track_tone u_tone (.estimate_3(wide_3), .estimate_13(wide_13), .estimate_16(wide_16), .*);
endmodule
EOT
read_slang gold/rtl/tbx_pkg.sv gold/rtl/tbx_track_tone.sv gold/track_tone_top.sv --top track_tone_top
prep -top track_tone_top
memory_map

[gate]
write_file gate/track_tone_top.sv <<EOT
module track_tone_top
import tbx_pkg::*;
(
input logic clk,
input track_cfg_t cfg,
input logic measured,
input logic decided,
input logic window_track,
input logic retune_window,
input logic window_clean,
input acc_result_t acc_1,
input logic signed [TRACK_OFFSET_BITS-1:0] applied_3,
input logic signed [TRACK_OFFSET_BITS-1:0] decided_3,
input logic signed [19:0] estimate_3,
input logic [7:0] run_3,
input logic signed [ETA_BITS-1:0] eta_re_3,
input logic signed [ETA_BITS-1:0] eta_im_3,
input logic enable_3,
input logic pulse_10,
output logic retune_3,
output logic signed [MEASURE_BITS-1:0] target_8,
output logic outlier_11,
output logic reacquire_11,
output logic bound_hit_13,
output logic taken_13,
output logic signed [19:0] estimate_13,
output logic signed [TRACK_OFFSET_BITS-1:0] applied_16,
output logic signed [TRACK_OFFSET_BITS-1:0] decided_16,
output logic signed [19:0] estimate_16,
output logic [7:0] run_16,
output logic estimate_13_fits,
output logic estimate_16_fits
);
logic signed [TRACK_ESTIMATE_BITS-1:0] wide_3;
logic signed [TRACK_ESTIMATE_BITS-1:0] wide_13;
logic signed [TRACK_ESTIMATE_BITS-1:0] wide_16;
assign wide_3 = estimate_3;
assign estimate_13 = wide_13[19:0];
assign estimate_16 = wide_16[19:0];
assign estimate_13_fits = wide_13 == TRACK_ESTIMATE_BITS'(estimate_13);
assign estimate_16_fits = wide_16 == TRACK_ESTIMATE_BITS'(estimate_16);
tbx_track_tone u_tone (.estimate_3(wide_3), .estimate_13(wide_13), .estimate_16(wide_16), .*);
endmodule
EOT
read_slang gate/rtl/tbx_pkg.sv gate/rtl/tbx_track_tone.sv gate/track_tone_top.sv --top track_tone_top
prep -top track_tone_top
memory_map

[match track_tone_top]
gold-nomatch /^(wide_(3|13|16)|u_tone\.(estimate_\w+|target_limited_12|update_limited_12|update_12|step_11|diff_8|diff_q|base_q|distance_14|threshold|jump_15|step_limit|bound|move_(up|down|jump)_15))\b/
gate-nomatch /^(wide_(3|13|16)|u_tone\.(estimate_\w+|target_limited_12|update_limited_12|update_12|step_11|diff_8|diff_q|base_q|distance_14|threshold|jump_15|step_limit|bound|move_(up|down|jump)_15))\b/

[strategy sat]
use sat
depth 2

[strategy deep]
use sat
depth 15
