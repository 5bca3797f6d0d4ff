# Staging pass and its mutant side by side at 64 tones, outputs compared over an invariant that
# holds every register equal but the tracking flag before the first start and the divider words
# that no valid bit marks. PDR is used because the SMT induction step did not finish in
# ten minutes on the divider stages.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D TBX_SMALL -D SYNTHESIS tbx_pkg.sv gold_stage.sv gate_stage.sv M156_miter.sv --top tbx_stage_track_miter
prep -top tbx_stage_track_miter
async2sync

[files]
tbx_pkg.sv gold/rtl/tbx_pkg.sv
gold_stage.sv gold/rtl/tbx_stage.sv
gate_stage.sv gate/rtl/tbx_stage.sv
M156_miter.sv
