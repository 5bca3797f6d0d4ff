# Time base and its mutant side by side at 64 tones, outputs compared by induction over an
# invariant that holds every register equal but the flag of a return to OFF while no change is
# held or planned. The pulse qualifier is left out, and the mutated copy reads the free outputs
# of the other copy's qualifier.

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D TBX_SMALL -D SYNTHESIS tbx_pkg.sv gold_time.sv gate_time.sv M164_miter.sv --top tbx_time_arm_off_miter
hierarchy -top tbx_time_arm_off_miter
proc
flatten
connect -set gate.u_pps.free_accept gold.u_pps.free_accept
connect -set gate.u_pps.free_status gold.u_pps.free_status
setundef -undriven -anyseq
prep -top tbx_time_arm_off_miter
async2sync

[files]
tbx_pkg.sv gold/rtl/tbx_pkg.sv
gold_time.sv gold/rtl/tbx_time.sv
gate_time.sv gate/rtl/tbx_time.sv
M164_miter.sv
