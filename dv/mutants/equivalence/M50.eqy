[gold]
read_slang -D TBX_SMALL gold/rtl/tbx_pkg.sv gold/rtl/tbx_count_jump.sv gold/rtl/tbx_adcfe.sv --top tbx_adcfe
prep -top tbx_adcfe

[gate]
read_slang -D TBX_SMALL gate/rtl/tbx_pkg.sv gate/rtl/tbx_count_jump.sv gate/rtl/tbx_adcfe.sv --top tbx_adcfe
prep -top tbx_adcfe

[strategy sat]
use sat
depth 2
