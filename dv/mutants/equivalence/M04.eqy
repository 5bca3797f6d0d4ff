[gold]
read_slang -D TBX_SMALL gold/rtl/tbx_pkg.sv gold/rtl/tbx_proto_pkg.sv gold/rtl/tbx_fft16.sv gold/rtl/tbx_split_tree.sv gold/rtl/tbx_anly.sv --top tbx_anly
prep -top tbx_anly

[gate]
read_slang -D TBX_SMALL gate/rtl/tbx_pkg.sv gate/rtl/tbx_proto_pkg.sv gate/rtl/tbx_fft16.sv gate/rtl/tbx_split_tree.sv gate/rtl/tbx_anly.sv --top tbx_anly
prep -top tbx_anly

[strategy sat]
use sat
depth 2
