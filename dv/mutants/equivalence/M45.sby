# Step arming and its mutant side by side, outputs compared by induction from the first GO after
# reset, since the sweep and search sequencers read them only while running

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang tbx_pkg.sv gold_arm.sv gate_arm.sv M45_miter.sv --top tbx_step_arm_miter
prep -top tbx_step_arm_miter
async2sync

[files]
tbx_pkg.sv gold/rtl/tbx_pkg.sv
gold_arm.sv gold/rtl/tbx_step_arm.sv
gate_arm.sv gate/rtl/tbx_step_arm.sv
M45_miter.sv
