# The meter has no build parameter that the mutated line reads, so the reduced build stands for both.
[gold]
read_slang -D TBX_SMALL gold/rtl/tbx_pkg.sv gold/rtl/tbx_split_tree.sv gold/rtl/tbx_crest.sv --top tbx_crest
prep -top tbx_crest

[gate]
read_slang -D TBX_SMALL gate/rtl/tbx_pkg.sv gate/rtl/tbx_split_tree.sv gate/rtl/tbx_crest.sv --top tbx_crest
prep -top tbx_crest

[strategy sat]
use sat
depth 2
