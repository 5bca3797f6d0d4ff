# Tracking loop, 8 tones, unbounded (k-induction of depth 4), with the estimator's outputs cut

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS tbx_pkg.sv tbx_ram_sp.sv tbx_track_tone.sv tbx_track.sv tbx_track_follower.sv tbx_track_formal.sv --top tbx_track_formal
cutpoint w:dut.g_lane*.u_tone.decided_16 w:dut.g_lane*.u_tone.estimate_16 w:dut.g_lane*.u_tone.run_16 w:dut.g_lane*.u_tone.estimate_13 w:dut.g_lane*.u_tone.taken_13 w:dut.g_lane*.u_tone.bound_hit_13 w:dut.g_lane*.u_tone.outlier_11 w:dut.g_lane*.u_tone.reacquire_11
prep -top tbx_track_formal

[files]
rtl/tbx_pkg.sv
rtl/tbx_ram_sp.sv
rtl/tbx_track_tone.sv
rtl/tbx_track.sv
dv/formal/tbx_track_follower.sv
dv/formal/tbx_track_formal.sv
