# Event store, 8 tones, E_max 4, with the coincidence marks cut
# The banks task is unbounded (k-induction, depth 6). The contents task is a bounded model check
# from reset to 46 cycles.

[tasks]
banks
contents

[options]
banks: mode prove
banks: depth 6
contents: mode bmc
contents: depth 46

[engines]
banks: smtbmc yices
contents: abc bmc3

[script]
banks: read_slang -D SYNTHESIS -D CHECK_BANKS tbx_pkg.sv tbx_ram_sp.sv tbx_event.sv tbx_event_formal.sv --top tbx_event_formal
contents: read_slang -D SYNTHESIS -D CHECK_CONTENTS tbx_pkg.sv tbx_ram_sp.sv tbx_event.sv tbx_event_formal.sv --top tbx_event_formal
cutpoint w:dut.mark_q
prep -top tbx_event_formal

[files]
rtl/tbx_pkg.sv
rtl/tbx_ram_sp.sv
rtl/tbx_event.sv
dv/formal/tbx_event_formal.sv
