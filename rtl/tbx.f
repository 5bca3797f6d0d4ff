rtl/tbx_pkg.sv
rtl/tbx_proto_pkg.sv
rtl/tbx_ram_sp.sv
rtl/tbx_reset_sync.sv
rtl/tbx_count_jump.sv
rtl/tbx_desc_fifo.sv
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
rtl/tbx_pps.sv
rtl/tbx_time.sv
rtl/tbx_cordic.sv
rtl/tbx_tone_lane.sv
rtl/tbx_refdelay.sv
rtl/tbx_tone.sv
rtl/tbx_csum.sv
rtl/tbx_split_tree.sv
rtl/tbx_fft16.sv
rtl/tbx_synth.sv
rtl/tbx_crest.sv
rtl/tbx_adcfe.sv
rtl/tbx_anly.sv
rtl/tbx_demod_acc.sv
rtl/tbx_result_buf.sv
rtl/tbx_demod.sv
rtl/tbx_qmon.sv
rtl/tbx_pulse_tone.sv
rtl/tbx_pulse.sv
rtl/tbx_track_tone.sv
rtl/tbx_track.sv
rtl/tbx_pkt_fifo.sv
rtl/tbx_event.sv
rtl/tbx_pkt.sv
rtl/tbx_top.sv
