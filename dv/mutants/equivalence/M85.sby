# Tone generator and its mutant side by side, outputs compared by induction over an invariant
# that holds every register equal but the staging flag and the staged tones not yet written,
# with landings only after every tone is staged

[options]
mode prove
depth 1

[engines]
smtbmc --unroll yices

[script]
read_slang -D TBX_SMALL -D SYNTHESIS tbx_pkg.sv tbx_ram_sp.sv fakeram_model.sv fakeram_256x128.sv tbx_cordic.sv tbx_tone_lane.sv tbx_refdelay.sv gold_tone.sv gate_tone.sv M85_miter.sv --top tbx_tone_stage_miter
prep -top tbx_tone_stage_miter
memory_map
opt_clean
async2sync

[files]
tbx_pkg.sv gold/rtl/tbx_pkg.sv
tbx_ram_sp.sv gold/rtl/tbx_ram_sp.sv
fakeram_model.sv gold/macros/fakeram_model.sv
fakeram_256x128.sv gold/macros/fakeram_256x128.sv
tbx_cordic.sv gold/rtl/tbx_cordic.sv
tbx_tone_lane.sv gold/rtl/tbx_tone_lane.sv
tbx_refdelay.sv gold/rtl/tbx_refdelay.sv
gold_tone.sv gold/rtl/tbx_tone.sv
gate_tone.sv gate/rtl/tbx_tone.sv
M85_miter.sv
