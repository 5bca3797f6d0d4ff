# Event store, 8 tones, E_max 4, with the coincidence marks cut
# Unbounded (k-induction, depth 4), with the model's banks and words tied to the unit's by helper
# properties

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D HELPERS tbx_pkg.sv tbx_ram_sp.sv tbx_event.sv tbx_event_formal.sv --top tbx_event_formal
cutpoint w:dut.mark_q
prep -top tbx_event_formal

[files]
rtl/tbx_pkg.sv
rtl/tbx_ram_sp.sv
rtl/tbx_event.sv
dv/formal/tbx_event_formal.sv
