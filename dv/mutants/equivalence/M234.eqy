# Both builds of the tracking unit, one instance each, in a wrapper that the config writes. The
# state and parameter banks that are macros are read as black boxes in both copies.

[gold]
write_file gold/track_builds.sv <<EOT
module track_builds
import tbx_pkg::*;
(
input logic clk,
input logic rst_n,
input drain_pair_t small_drain,
input logic small_drain_soon,
input track_discard_t small_discard,
input track_ctl_t small_ctl,
output track_pair_t small_out,
output pulse_in_t small_pulse_in,
input pulse_bits_t small_pulse_bits,
output track_status_t small_status,
input drain_pair_t product_drain,
input logic product_drain_soon,
input track_discard_t product_discard,
input track_ctl_t product_ctl,
output track_pair_t product_out,
output pulse_in_t product_pulse_in,
input pulse_bits_t product_pulse_bits,
output track_status_t product_status
);
tbx_track #(.CFG(CFG_SMALL)) u_small (.clk(clk), .rst_n(rst_n), .drain(small_drain), .drain_soon(small_drain_soon), .discard(small_discard), .ctl(small_ctl), .out(small_out), .pulse_in(small_pulse_in), .pulse_bits(small_pulse_bits), .status(small_status));
tbx_track #(.CFG(CFG_PRODUCT)) u_product (.clk(clk), .rst_n(rst_n), .drain(product_drain), .drain_soon(product_drain_soon), .discard(product_discard), .ctl(product_ctl), .out(product_out), .pulse_in(product_pulse_in), .pulse_bits(product_pulse_bits), .status(product_status));
endmodule
EOT
read_slang gold/rtl/tbx_pkg.sv gold/rtl/tbx_ram_sp.sv gold/macros/fakeram_32x46.sv gold/macros/fakeram7_64x256.sv gold/macros/fakeram7_256x256.sv gold/macros/fakeram_256x128.sv gold/macros/fakeram7_2048x39.sv gold/macros/fakeram_model.sv gold/rtl/tbx_track_tone.sv gold/rtl/tbx_track.sv gold/track_builds.sv --top track_builds --blackboxed-module fakeram_32x46 --blackboxed-module fakeram7_64x256 --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram_256x128 --blackboxed-module fakeram7_2048x39
prep -top track_builds
memory_map

[gate]
write_file gate/track_builds.sv <<EOT
module track_builds
import tbx_pkg::*;
(
input logic clk,
input logic rst_n,
input drain_pair_t small_drain,
input logic small_drain_soon,
input track_discard_t small_discard,
input track_ctl_t small_ctl,
output track_pair_t small_out,
output pulse_in_t small_pulse_in,
input pulse_bits_t small_pulse_bits,
output track_status_t small_status,
input drain_pair_t product_drain,
input logic product_drain_soon,
input track_discard_t product_discard,
input track_ctl_t product_ctl,
output track_pair_t product_out,
output pulse_in_t product_pulse_in,
input pulse_bits_t product_pulse_bits,
output track_status_t product_status
);
tbx_track #(.CFG(CFG_SMALL)) u_small (.clk(clk), .rst_n(rst_n), .drain(small_drain), .drain_soon(small_drain_soon), .discard(small_discard), .ctl(small_ctl), .out(small_out), .pulse_in(small_pulse_in), .pulse_bits(small_pulse_bits), .status(small_status));
tbx_track #(.CFG(CFG_PRODUCT)) u_product (.clk(clk), .rst_n(rst_n), .drain(product_drain), .drain_soon(product_drain_soon), .discard(product_discard), .ctl(product_ctl), .out(product_out), .pulse_in(product_pulse_in), .pulse_bits(product_pulse_bits), .status(product_status));
endmodule
EOT
read_slang gate/rtl/tbx_pkg.sv gate/rtl/tbx_ram_sp.sv gate/macros/fakeram_32x46.sv gate/macros/fakeram7_64x256.sv gate/macros/fakeram7_256x256.sv gate/macros/fakeram_256x128.sv gate/macros/fakeram7_2048x39.sv gate/macros/fakeram_model.sv gate/rtl/tbx_track_tone.sv gate/rtl/tbx_track.sv gate/track_builds.sv --top track_builds --blackboxed-module fakeram_32x46 --blackboxed-module fakeram7_64x256 --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram_256x128 --blackboxed-module fakeram7_2048x39
prep -top track_builds
memory_map

[strategy sat]
use sat
depth 2
