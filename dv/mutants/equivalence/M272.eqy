# The capture page takes its types as parameters. The wrapper binds the change status to a
# struct of the one field that the page reads, and the other types to the package's.

[gold]
write_file gold/capture_regs_top.sv <<EOT
module capture_regs_top
import tbx_pkg::*;
(
input logic clk,
input logic rst_n,
input page_req_t req,
output page_rsp_t rsp,
input capture_tag_t capture_written,
input time_rsp_t time_rsp,
input capture_status_t capture_status,
input event_status_t event_status,
output capture_cfg_t cfg,
output logic write_mode
);
typedef struct packed {
capture_tag_t capture_written;
} status_t;
status_t status;
assign status.capture_written = capture_written;
tbx_capture_regs #(.req_t(page_req_t), .rsp_t(page_rsp_t), .status_t(status_t)) u_capture_regs (.*);
endmodule
EOT
read_slang gold/rtl/tbx_pkg.sv gold/rtl/tbx_counters.sv gold/rtl/tbx_capture_regs.sv gold/capture_regs_top.sv --top capture_regs_top
prep -top capture_regs_top

[gate]
write_file gate/capture_regs_top.sv <<EOT
module capture_regs_top
import tbx_pkg::*;
(
input logic clk,
input logic rst_n,
input page_req_t req,
output page_rsp_t rsp,
input capture_tag_t capture_written,
input time_rsp_t time_rsp,
input capture_status_t capture_status,
input event_status_t event_status,
output capture_cfg_t cfg,
output logic write_mode
);
typedef struct packed {
capture_tag_t capture_written;
} status_t;
status_t status;
assign status.capture_written = capture_written;
tbx_capture_regs #(.req_t(page_req_t), .rsp_t(page_rsp_t), .status_t(status_t)) u_capture_regs (.*);
endmodule
EOT
read_slang gate/rtl/tbx_pkg.sv gate/rtl/tbx_counters.sv gate/rtl/tbx_capture_regs.sv gate/capture_regs_top.sv --top capture_regs_top
prep -top capture_regs_top

[strategy sat]
use sat
depth 2
