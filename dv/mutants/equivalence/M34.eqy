[gold]
read_slang -D TBX_SMALL gold/rtl/tbx_pkg.sv gold/rtl/tbx_pps.sv gold/rtl/tbx_time.sv --top tbx_time
prep -top tbx_time

[gate]
read_slang -D TBX_SMALL gate/rtl/tbx_pkg.sv gate/rtl/tbx_pps.sv gate/rtl/tbx_time.sv --top tbx_time
prep -top tbx_time

[strategy sat]
use sat
depth 2
