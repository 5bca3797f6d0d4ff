# Formal proofs and their assertions in simulation

FORMAL_BUILD := $(BUILD)/formal
FORMAL_SVA_DIR := dv/formal/sva
# Follower logic that the checkers share with the proof harnesses
FORMAL_FOLLOW_change := dv/formal/tbx_change_follower.sv
FORMAL_FOLLOW_landing := dv/formal/tbx_landing_follower.sv
FORMAL_FOLLOW_track := dv/formal/tbx_track_follower.sv
FORMAL_FOLLOWERS := $(FORMAL_FOLLOW_change) $(FORMAL_FOLLOW_landing) $(FORMAL_FOLLOW_track)
FORMAL_SVA_ALL := $(sort $(wildcard $(FORMAL_SVA_DIR)/*_sva.sv)) $(FORMAL_FOLLOWERS)

# Checkers bound in each unit testbench
FORMAL_SVA_regs := $(FORMAL_SVA_DIR)/tbx_regs_sva.sv $(FORMAL_SVA_DIR)/tbx_time_sva.sv \
    $(FORMAL_SVA_DIR)/tbx_pps_sva.sv $(FORMAL_SVA_DIR)/tbx_change_sva.sv \
    $(FORMAL_SVA_DIR)/tbx_time_track_sva.sv $(FORMAL_FOLLOW_change) $(FORMAL_FOLLOW_landing)
FORMAL_SVA_demod := $(FORMAL_SVA_DIR)/tbx_demod_sva.sv $(FORMAL_SVA_DIR)/tbx_desc_fifo_sva.sv
FORMAL_SVA_pkt := $(FORMAL_SVA_DIR)/tbx_pkt_sva.sv $(FORMAL_SVA_DIR)/tbx_pkt_kinds_sva.sv
FORMAL_SVA_track := $(FORMAL_SVA_DIR)/tbx_track_sva.sv $(FORMAL_FOLLOW_track)
FORMAL_SVA_event := $(FORMAL_SVA_DIR)/tbx_event_sva.sv
FORMAL_SVA_UNITS := regs demod pkt track event

# Top-level cases that load the hand-off, the stream and the sequencer hardest, four that
# switch the record format or cancel tracking changes, and four capture cases that drop event
# frames, switch the output select, lose events beyond E_max and reset while a frame is read,
# and a search whose best's staging pass starts in the cycle of a rejected write
FORMAL_SVA_CASES := start_back_to_back start_stop long_stall_drops stall_64 reset_mid_traffic \
    apb_errors landing_swap_n_loopback swap_n_start_one_window restart_offsets \
    pps_missing_pulse pps_reacquire track_mode_cycle track_commit_cancel \
    track_commit_at_landing track_return_at_request capture_stall_drops capture_output_switch \
    capture_emax_lost capture_reset_mid search_best_rejected

.PHONY: formal formal-sva

formal:
	@mkdir -p $(FORMAL_BUILD)
	FORMAL_BUILD=$(FORMAL_BUILD) bash dv/formal/prove.sh

formal-sva: $(addprefix formal-sva-unit-,$(FORMAL_SVA_UNITS)) $(addprefix formal-sva-case-,$(FORMAL_SVA_CASES))
	@echo "formal-sva: $(words $(FORMAL_SVA_UNITS)) unit and $(words $(FORMAL_SVA_CASES)) top-level runs passed"

formal-sva-unit-%:
	@mkdir -p $(FORMAL_BUILD)/sva/unit/$*
	@echo "formal-sva: unit $* with $(notdir $(FORMAL_SVA_$*))"
	@if [ -f dv/unit/$*/gen_vectors.py ]; then $(PYTHON) dv/unit/$*/gen_vectors.py --out $(FORMAL_BUILD)/sva/unit/$*; fi
	$(SIM_RUN) -f dv/unit/$*/files.f $(FORMAL_SVA_$*) --top tb_$* +vectors=$(FORMAL_BUILD)/sva/unit/$*

formal-sva-case-%:
	@mkdir -p $(FORMAL_BUILD)/sva/cases/$*
	@echo "formal-sva: case $* with every checker"
	$(PYTHON) dv/model/gen_case.py dv/tests/cases/$*.json --out $(FORMAL_BUILD)/sva/cases/$*
	$(SIM_RUN) -f $(SMALL_F) -f $(MACROS_F) -f $(TB_F) $(FORMAL_SVA_ALL) --top tb_top +case=$(FORMAL_BUILD)/sva/cases/$*
