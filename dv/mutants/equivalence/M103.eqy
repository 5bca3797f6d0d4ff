# The settings unit takes its request and response types as parameters, so a wrapper that the
# script writes binds them to the package's types. Nothing in it depends on the build.

[gold]
write_file gold/settings_top.sv <<EOT
module settings_top
import tbx_pkg::*;
(
input logic clk,
input logic rst_n,
input settings_req_t req,
output settings_rsp_t rsp
);
tbx_settings #(.req_t(settings_req_t), .rsp_t(settings_rsp_t)) u_settings (.*);
endmodule
EOT
read_slang gold/rtl/tbx_pkg.sv gold/rtl/tbx_settings.sv gold/settings_top.sv --top settings_top
prep -top settings_top

[gate]
write_file gate/settings_top.sv <<EOT
module settings_top
import tbx_pkg::*;
(
input logic clk,
input logic rst_n,
input settings_req_t req,
output settings_rsp_t rsp
);
tbx_settings #(.req_t(settings_req_t), .rsp_t(settings_rsp_t)) u_settings (.*);
endmodule
EOT
read_slang gate/rtl/tbx_pkg.sv gate/rtl/tbx_settings.sv gate/settings_top.sv --top settings_top
prep -top settings_top

[strategy sat]
use sat
depth 2
