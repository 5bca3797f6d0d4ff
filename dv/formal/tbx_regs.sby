# Register file

[tasks]
handshake: default
rejected: default
# Wait bound at 16 tones, with the outputs that no table access waits for and the search's ranking cut
wait: cut default
# Wait limit one cycle short, which must fail
wait_tight: cut
# Tracking-change protocol at 16 tones, and the time of a tracking pass at 8 tones
protocol: default
pass: default

[options]
mode prove
rejected: depth 4
wait_tight: expect fail

[engines]
# Toggle off the anytime schedule that the engine sets, as for the sequencer's cancel task.
# Merging the equivalent registers and rewriting the network first halves the time of PDR here.
handshake: abc scorr; dc2; pdr -l
wait: abc scorr; dc2; pdr -l
wait_tight: abc scorr; dc2; pdr -l
protocol: abc scorr; dc2; pdr -l
pass: abc scorr; dc2; pdr -l
rejected: smtbmc yices

[script]
handshake: read_slang -D SYNTHESIS tbx_pkg.sv tbx_ram_sp.sv tbx_stage.sv tbx_step_arm.sv tbx_sweep.sv tbx_search.sv tbx_settings.sv tbx_mon_regs.sv tbx_pps_regs.sv tbx_counters.sv tbx_table.sv tbx_change.sv tbx_main_regs.sv tbx_track_regs.sv tbx_capture_regs.sv tbx_crest_regs.sv tbx_regs.sv tbx_change_follower.sv tbx_regs_formal.sv --top tbx_regs_formal
wait: read_slang -D SYNTHESIS -D CHECK_WAIT -G TONES=16 tbx_pkg.sv tbx_ram_sp.sv tbx_stage.sv tbx_step_arm.sv tbx_sweep.sv tbx_search.sv tbx_settings.sv tbx_mon_regs.sv tbx_pps_regs.sv tbx_counters.sv tbx_table.sv tbx_change.sv tbx_main_regs.sv tbx_track_regs.sv tbx_capture_regs.sv tbx_crest_regs.sv tbx_regs.sv tbx_change_follower.sv tbx_regs_formal.sv --top tbx_regs_formal
wait_tight: read_slang -D SYNTHESIS -D CHECK_WAIT -G TONES=16 -G WAIT_LIMIT=30 tbx_pkg.sv tbx_ram_sp.sv tbx_stage.sv tbx_step_arm.sv tbx_sweep.sv tbx_search.sv tbx_settings.sv tbx_mon_regs.sv tbx_pps_regs.sv tbx_counters.sv tbx_table.sv tbx_change.sv tbx_main_regs.sv tbx_track_regs.sv tbx_capture_regs.sv tbx_crest_regs.sv tbx_regs.sv tbx_change_follower.sv tbx_regs_formal.sv --top tbx_regs_formal
protocol: read_slang -D SYNTHESIS -D CHECK_PROTOCOL -G TONES=16 tbx_pkg.sv tbx_ram_sp.sv tbx_stage.sv tbx_step_arm.sv tbx_sweep.sv tbx_search.sv tbx_settings.sv tbx_mon_regs.sv tbx_pps_regs.sv tbx_counters.sv tbx_table.sv tbx_change.sv tbx_main_regs.sv tbx_track_regs.sv tbx_capture_regs.sv tbx_crest_regs.sv tbx_regs.sv tbx_change_follower.sv tbx_regs_formal.sv --top tbx_regs_formal
pass: read_slang -D SYNTHESIS -D CHECK_PROTOCOL -D CHECK_PASS_TIME -G TONES=8 tbx_pkg.sv tbx_ram_sp.sv tbx_stage.sv tbx_step_arm.sv tbx_sweep.sv tbx_search.sv tbx_settings.sv tbx_mon_regs.sv tbx_pps_regs.sv tbx_counters.sv tbx_table.sv tbx_change.sv tbx_main_regs.sv tbx_track_regs.sv tbx_capture_regs.sv tbx_crest_regs.sv tbx_regs.sv tbx_change_follower.sv tbx_regs_formal.sv --top tbx_regs_formal
rejected: read_slang -D SYNTHESIS -D CHECK_REJECTED tbx_pkg.sv tbx_ram_sp.sv tbx_stage.sv tbx_step_arm.sv tbx_sweep.sv tbx_search.sv tbx_settings.sv tbx_mon_regs.sv tbx_pps_regs.sv tbx_counters.sv tbx_table.sv tbx_change.sv tbx_main_regs.sv tbx_track_regs.sv tbx_capture_regs.sv tbx_crest_regs.sv tbx_regs.sv tbx_change_follower.sv tbx_regs_formal.sv --top tbx_regs_formal
cut: cutpoint w:dut.u_main.counter_value w:dut.mon_page_rsp w:dut.pps_page_rsp w:dut.u_change.settings_rsp w:dut.track_page_rsp w:dut.capture_page_rsp w:dut.crest_page_rsp w:dut.u_change.plan_stage w:dut.u_change.u_search.report_better
prep -top tbx_regs_formal

[files]
rtl/tbx_pkg.sv
rtl/tbx_ram_sp.sv
rtl/tbx_stage.sv
rtl/tbx_step_arm.sv
rtl/tbx_sweep.sv
rtl/tbx_search.sv
rtl/tbx_settings.sv
rtl/tbx_mon_regs.sv
rtl/tbx_pps_regs.sv
rtl/tbx_counters.sv
rtl/tbx_table.sv
rtl/tbx_change.sv
rtl/tbx_main_regs.sv
rtl/tbx_track_regs.sv
rtl/tbx_capture_regs.sv
rtl/tbx_crest_regs.sv
rtl/tbx_regs.sv
dv/formal/tbx_change_follower.sv
dv/formal/tbx_regs_formal.sv
