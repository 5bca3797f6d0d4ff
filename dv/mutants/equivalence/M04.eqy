[gold]
read_slang -D TBX_SMALL gold/rtl/tbx_pkg.sv M04_clamp.sv --top m04_clamp
prep -top m04_clamp

[gate]
read_slang -D TBX_SMALL gate/rtl/tbx_pkg.sv M04_clamp.sv --top m04_clamp
prep -top m04_clamp

[strategy sat]
use sat
depth 1
