# The tracking page takes its types as parameters. The wrapper binds the change status to a
# struct of the fields that the page reads, and the other types to the package's.

[gold]
write_file gold/track_regs_top.sv <<EOT
module track_regs_top
import tbx_pkg::*;
(
input logic clk,
input logic rst_n,
input page_req_t req,
output page_rsp_t rsp,
input logic [125:0] status_bits,
input time_rsp_t time_rsp,
input track_status_t track_status,
output track_mode_e mode,
output track_cfg_t cfg,
output logic [2:0] ctl_bits
);
typedef struct packed {
logic pending;
logic sweep_running;
logic track_written;
logic off_pending;
logic track_pass;
logic loop_on;
logic excite_held;
search_rsp_t search;
} status_t;
typedef struct packed {
logic write_return;
logic write_setting;
logic setting_on;
} ctl_t;
status_t status;
ctl_t ctl;
assign status = status_bits;
assign ctl_bits = ctl;
tbx_track_regs #(.req_t(page_req_t), .rsp_t(page_rsp_t), .status_t(status_t), .ctl_t(ctl_t)) u_track_regs (.*);
endmodule
EOT
read_slang gold/rtl/tbx_pkg.sv gold/rtl/tbx_counters.sv gold/rtl/tbx_track_regs.sv gold/track_regs_top.sv --top track_regs_top
prep -top track_regs_top

[gate]
write_file gate/track_regs_top.sv <<EOT
module track_regs_top
import tbx_pkg::*;
(
input logic clk,
input logic rst_n,
input page_req_t req,
output page_rsp_t rsp,
input logic [125:0] status_bits,
input time_rsp_t time_rsp,
input track_status_t track_status,
output track_mode_e mode,
output track_cfg_t cfg,
output logic [2:0] ctl_bits
);
typedef struct packed {
logic pending;
logic sweep_running;
logic track_written;
logic off_pending;
logic track_pass;
logic loop_on;
logic excite_held;
search_rsp_t search;
} status_t;
typedef struct packed {
logic write_return;
logic write_setting;
logic setting_on;
} ctl_t;
status_t status;
ctl_t ctl;
assign status = status_bits;
assign ctl_bits = ctl;
tbx_track_regs #(.req_t(page_req_t), .rsp_t(page_rsp_t), .status_t(status_t), .ctl_t(ctl_t)) u_track_regs (.*);
endmodule
EOT
read_slang gate/rtl/tbx_pkg.sv gate/rtl/tbx_counters.sv gate/rtl/tbx_track_regs.sv gate/track_regs_top.sv --top track_regs_top
prep -top track_regs_top

[strategy sat]
use sat
depth 2
