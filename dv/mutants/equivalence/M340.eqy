# The lane's sign delay has the same length in both builds, so the reduced build stands for both.
# The CORDIC's constant start vector folds into bits that match each other, so the CORDIC is left
# unmatched and each partition that reads it takes it whole. Its stage arrays are mapped to flops,
# which the SAT strategies take, and the deeper induction covers its latency. The assertions are
# left out, as in synthesis.
[gold]
read_slang -D TBX_SMALL -D SYNTHESIS gold/rtl/tbx_pkg.sv gold/rtl/tbx_count_jump.sv gold/rtl/tbx_cordic.sv gold/rtl/tbx_tone_lane.sv --top tbx_tone_lane
prep -top tbx_tone_lane
memory_map

[gate]
read_slang -D TBX_SMALL -D SYNTHESIS gate/rtl/tbx_pkg.sv gate/rtl/tbx_count_jump.sv gate/rtl/tbx_cordic.sv gate/rtl/tbx_tone_lane.sv --top tbx_tone_lane
prep -top tbx_tone_lane
memory_map

[match tbx_tone_lane]
gold-nomatch u_cordic.*
gate-nomatch u_cordic.*

[strategy sat]
use sat
depth 2

[strategy deep]
use sat
depth 8
