# The page has no build parameter, so this one proof covers both builds.
[gold]
read_slang gold/rtl/tbx_pkg.sv gold/rtl/tbx_counters.sv gold/rtl/tbx_pps_regs.sv --top tbx_pps_regs
prep -top tbx_pps_regs

[gate]
read_slang gate/rtl/tbx_pkg.sv gate/rtl/tbx_counters.sv gate/rtl/tbx_pps_regs.sv --top tbx_pps_regs
prep -top tbx_pps_regs

[strategy sat]
use sat
depth 2
