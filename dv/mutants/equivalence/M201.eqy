# The estimate widens by one bit in the mutated package, so both copies sit in a wrapper with
# the release's 20-bit estimate ports. The wrapper sign-extends the estimate in and reports
# whether each estimate out is the sign extension of its low 20 bits, which holds trivially in
# the design. The signals whose width follows the estimate are left unmatched, and the deep
# strategy's induction covers the eleven stages from the estimate in to the estimate out.

[gold]
write_file gold/track_tone_top.sv <<EOT
module track_tone_top
import tbx_pkg::*;
(
input logic clk,
input track_cfg_t cfg,
input logic measured,
input logic decided,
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
output logic retune_3,
output logic outlier_9,
output logic reacquire_9,
output logic bound_hit_11,
output logic taken_11,
output logic signed [19:0] estimate_11,
output logic signed [TRACK_OFFSET_BITS-1:0] applied_14,
output logic signed [TRACK_OFFSET_BITS-1:0] decided_14,
output logic signed [19:0] estimate_14,
output logic [7:0] run_14,
output logic estimate_11_fits,
output logic estimate_14_fits
);
logic signed [TRACK_ESTIMATE_BITS-1:0] wide_3;
logic signed [TRACK_ESTIMATE_BITS-1:0] wide_11;
logic signed [TRACK_ESTIMATE_BITS-1:0] wide_14;
assign wide_3 = estimate_3;
assign estimate_11 = wide_11[19:0];
assign estimate_14 = wide_14[19:0];
assign estimate_11_fits = wide_11 == TRACK_ESTIMATE_BITS'(estimate_11);
assign estimate_14_fits = wide_14 == TRACK_ESTIMATE_BITS'(estimate_14);
tbx_track_tone u_tone (.estimate_3(wide_3), .estimate_11(wide_11), .estimate_14(wide_14), .*);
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
output logic retune_3,
output logic outlier_9,
output logic reacquire_9,
output logic bound_hit_11,
output logic taken_11,
output logic signed [19:0] estimate_11,
output logic signed [TRACK_OFFSET_BITS-1:0] applied_14,
output logic signed [TRACK_OFFSET_BITS-1:0] decided_14,
output logic signed [19:0] estimate_14,
output logic [7:0] run_14,
output logic estimate_11_fits,
output logic estimate_14_fits
);
logic signed [TRACK_ESTIMATE_BITS-1:0] wide_3;
logic signed [TRACK_ESTIMATE_BITS-1:0] wide_11;
logic signed [TRACK_ESTIMATE_BITS-1:0] wide_14;
assign wide_3 = estimate_3;
assign estimate_11 = wide_11[19:0];
assign estimate_14 = wide_14[19:0];
assign estimate_11_fits = wide_11 == TRACK_ESTIMATE_BITS'(estimate_11);
assign estimate_14_fits = wide_14 == TRACK_ESTIMATE_BITS'(estimate_14);
tbx_track_tone u_tone (.estimate_3(wide_3), .estimate_11(wide_11), .estimate_14(wide_14), .*);
endmodule
EOT
read_slang gate/rtl/tbx_pkg.sv gate/rtl/tbx_track_tone.sv gate/track_tone_top.sv --top track_tone_top
prep -top track_tone_top
memory_map

[match track_tone_top]
gold-nomatch /^(wide_(3|11|14)|u_tone\.(estimate_\w+|target_limited_10|update_limited_10|update_10|step_9|diff_8|base_q|distance_12|threshold|jump_13|step_limit|bound|move_(up|down|jump)_13))\b/
gate-nomatch /^(wide_(3|11|14)|u_tone\.(estimate_\w+|target_limited_10|update_limited_10|update_10|step_9|diff_8|base_q|distance_12|threshold|jump_13|step_limit|bound|move_(up|down|jump)_13))\b/

[strategy sat]
use sat
depth 2

[strategy deep]
use sat
depth 13
