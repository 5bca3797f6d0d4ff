# Tabuaeran-FMUX build and test

SHELL := /bin/bash
BUILD := build
PYTHON ?= python3

.DEFAULT_GOAL := help

include tools/tools.mk
-include tools/flow.mk
-include dv/coverage.mk
-include dv/formal/formal.mk

RTL_F := rtl/tbx.f
SMALL_F := rtl/tbx_small.f
MACROS_F := dv/macros/macros.f
MACRO_MODELS := $(wildcard dv/macros/*.sv)
TB_F := dv/tb/files.f

UNITS := $(sort $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/files.f)))))
CASES := $(sort $(basename $(notdir $(wildcard dv/tests/cases/*.json))))
PRODUCT_CASES := $(filter noise_floor noise_floor_square %_1024,$(CASES))
TOP_CASES := $(filter-out $(PRODUCT_CASES),$(CASES))

# Assertions sample the synchronized reset in disable iff, which Verilator reports as a
# reset net used synchronously; no logic uses it that way.
VERILATOR_LINT := verilator --lint-only -Wall -Wno-SYNCASYNCNET --quiet-stats
SLANG := slang --quiet

.PHONY: help lint test test-random elab model-test noise-floor noise-floor-square crest-factor glitch-target pulse-target mutants clean pps-two-chips \
	monitor-switch kinds-fault

help:
	@echo "targets: lint test elab coverage formal mutants model-test noise-floor noise-floor-square crest-factor glitch-target pulse-target kinds-fault unit-<name> case-<name> case-random-<name>[.<seed>] test-random product-case-<name>"
	@echo "release: synth pnr equivalence gate-sim"

# Lint both shipped builds
lint: lint-product lint-small

lint-product:
	@echo "lint: product build (1024 tones)"
	$(VERILATOR_LINT) -f $(RTL_F) $(MACRO_MODELS) --top-module tbx_top
	$(SLANG) -f $(RTL_F) $(MACRO_MODELS) --top tbx_top
	@echo "lint: product build clean"

lint-small:
	@echo "lint: reduced build (64 tones)"
	$(VERILATOR_LINT) -f $(SMALL_F) $(MACRO_MODELS) --top-module tbx_top
	$(SLANG) -f $(SMALL_F) $(MACRO_MODELS) --top tbx_top
	@echo "lint: reduced build clean"

# Synthesis read of the whole design
elab: elab-product elab-small

elab-product:
	@echo "elab: product build (1024 tones)"
	$(GATE_LINT) $(GATE_LINT_MODELS) --top tbx_top -f $(RTL_F)
	@echo "elab: product build clean"

elab-small:
	@echo "elab: reduced build (64 tones)"
	$(GATE_LINT) $(GATE_LINT_MODELS) --top tbx_top -f $(SMALL_F)
	@echo "elab: reduced build clean"

# Self-checking tests
test:
	$(PYTHON) scripts/run_suite.py --known dv/known_issues.txt --logs $(BUILD)/logs model-test $(addprefix unit-,$(UNITS)) \
	  $(addprefix case-,$(TOP_CASES)) pps-two-chips $(addprefix product-case-,$(filter-out noise_floor noise_floor_square crest_factor%,$(PRODUCT_CASES))) \
	  noise-floor noise-floor-square crest-factor \
	  glitch-target pulse-target monitor-switch kinds-fault $(RANDOM_RUNS)

model-test:
	$(PYTHON) -m pytest -q dv/model/tests

# UNIT_VECTORS names a folder of finished vector sets, one per unit, made by the same generators.
# The mutant runs use it to generate each set once rather than once a mutant.
unit-%:
	@mkdir -p $(BUILD)/unit/$*
	@if [ ! -f dv/unit/$*/gen_vectors.py ]; then :; \
	elif [ -n "$(UNIT_VECTORS)" ] && [ -f "$(UNIT_VECTORS)/$*.done" ]; then \
	  echo "unit-$*: vectors copied from $(UNIT_VECTORS)/$*"; cp -R "$(UNIT_VECTORS)/$*/." $(BUILD)/unit/$*/; \
	else $(PYTHON) dv/unit/$*/gen_vectors.py --out $(BUILD)/unit/$*; fi
	$(SIM_RUN) -f dv/unit/$*/files.f --top tb_$* +vectors=$(BUILD)/unit/$*

case-%:
	@mkdir -p $(BUILD)/cases/$*
	$(PYTHON) dv/model/gen_case.py dv/tests/cases/$*.json --out $(BUILD)/cases/$*
	$(SIM_RUN) -f $(SMALL_F) -f $(MACROS_F) -f $(TB_F) --top tb_top +case=$(BUILD)/cases/$*

# Top-level cases from a random two-state start of the whole block, two seeds each
# The list takes one case for every input select, converter feature, start, stop, reset and stall
# path rather than every case, to keep CI within its time.
RANDOM_CASES ?= loopback_basic adc_converter_loop channel_gain_adc sum_injection_events reset_mid_traffic \
	first_cycle_access start_stop restart_offsets long_stall_drops clip_in_phase frontend_freeze_readback \
	landing_swap_n_adc output_latency
RANDOM_SEEDS ?= 1 2
RANDOM_RUNS = $(foreach seed,$(RANDOM_SEEDS),$(addsuffix .$(seed),$(addprefix case-random-,$(RANDOM_CASES))))

test-random:
	$(PYTHON) scripts/run_suite.py --known dv/known_issues.txt --logs $(BUILD)/logs $(RANDOM_RUNS)

# Run case-random-<name>.<seed>, or case-random-<name> with SEED
case-random-%: SEED = $(or $(patsubst .%,%,$(suffix $*)),1)
case-random-%:
	@mkdir -p $(BUILD)/random/seed$(SEED)/$(basename $*)
	$(PYTHON) dv/model/gen_case.py dv/tests/cases/$(basename $*).json --out $(BUILD)/random/seed$(SEED)/$(basename $*)
	$(SIM_RUN) $(SIM_RANDOM_STATE) -f $(SMALL_F) -f $(MACROS_F) -f $(TB_F) --top tb_top \
	  +case=$(BUILD)/random/seed$(SEED)/$(basename $*)

# Two chips on one PPS, resets released 1, 2 and 3 cycles apart, then once more 2 cycles apart with the loop on
TWO_CHIPS_F := dv/tb/two_chips.f
TRACK_SKEW := 2

pps-two-chips:
	@mkdir -p $(BUILD)/two_chips $(BUILD)/two_chips_track
	$(PYTHON) dv/model/gen_two_chips.py dv/tests/cases/pps_two_chips.json --out $(BUILD)/two_chips
	$(PYTHON) dv/model/gen_two_chips.py dv/tests/cases/pps_two_chips_track.json --out $(BUILD)/two_chips_track \
	  --skews $(TRACK_SKEW)
	status=0; for skew in 1 2 3; do \
	  $(SIM_RUN) -f $(SMALL_F) -f $(MACROS_F) -f $(TWO_CHIPS_F) --top tb_two_chips +case_a=$(BUILD)/two_chips/skew_0 \
	    +case_b=$(BUILD)/two_chips/skew_$$skew +skew=$$skew +cycles=$$(wc -l < $(BUILD)/two_chips/skew_0/ready.txt) \
	    || { echo "pps-two-chips: skew $$skew failed"; status=1; }; \
	done; \
	$(SIM_RUN) -f $(SMALL_F) -f $(MACROS_F) -f $(TWO_CHIPS_F) --top tb_two_chips +case_a=$(BUILD)/two_chips_track/skew_0 \
	  +case_b=$(BUILD)/two_chips_track/skew_$(TRACK_SKEW) +skew=$(TRACK_SKEW) \
	  +cycles=$$(wc -l < $(BUILD)/two_chips_track/skew_0/ready.txt) \
	  || { echo "pps-two-chips: the run with the loop on failed"; status=1; }; \
	exit $$status

# Compile checks: both builds of the design, then the testbench
build-design:
	$(SLANG) -f $(RTL_F) $(MACRO_MODELS) --top tbx_top
	$(SLANG) -f $(SMALL_F) $(MACRO_MODELS) --top tbx_top

build-unit-%: build-design
	$(SIM_LINT) -f dv/unit/$*/files.f --top tb_$*

build-case-%: build-design
	$(SIM_LINT) -f $(SMALL_F) -f $(MACROS_F) -f $(TB_F) --top tb_top

build-product-case-%: build-design
	$(SIM_LINT) +define+TBX_TONES=1024 -f $(RTL_F) -f $(MACROS_F) -f $(TB_F) --top tb_top

# Every 64-tone case of a feature, for a mutant row that needs several cases
CASE_GROUPS := monitor pps sweep settings square plan crest search

define case_group
cases-$(1): $(addprefix case-,$(filter $(1)_%,$(TOP_CASES)))
	@echo "cases-$(1): $$(words $$^) cases passed"
endef

$(foreach group,$(CASE_GROUPS),$(eval $(call case_group,$(group))))

build-cases-%: build-design
	$(SIM_LINT) -f $(SMALL_F) -f $(MACROS_F) -f $(TB_F) --top tb_top

# One-line RTL faults against their tests
mutants:
	$(PYTHON) scripts/run_mutants.py

# Equivalence proofs of every mutant listed in dv/mutants/equivalent.txt, one hour each at most,
# PROOF_JOBS at once
PROOF_JOBS ?= 3
.PHONY: mutant-proofs
mutant-proofs:
	$(PYTHON) scripts/prove_mutant.py --work $(BUILD)/equivalence --timeout 3600 --jobs $(PROOF_JOBS)

product-case-%:
	@mkdir -p $(BUILD)/cases/$*
	$(PYTHON) dv/model/gen_case.py dv/tests/cases/$*.json --out $(BUILD)/cases/$*
	$(SIM_RUN) +define+TBX_TONES=1024 -f $(RTL_F) -f $(MACROS_F) -f $(TB_F) --top tb_top +case=$(BUILD)/cases/$*

# Noise floor at 1,024 tones, scored against the float64 chain
noise-floor: product-case-noise_floor
	$(PYTHON) dv/model/noise_floor.py --case dv/tests/cases/noise_floor.json --frames $(BUILD)/cases/noise_floor/received.txt

# Noise floor in square mode, on a tone set free of square-mode collisions
noise-floor-square: product-case-noise_floor_square
	$(PYTHON) dv/model/noise_floor.py --case dv/tests/cases/noise_floor_square.json --excitation square \
	  --frames $(BUILD)/cases/noise_floor_square/received.txt

# Crest factor of 1,024 square tones after a 16-seed search, and the same in SINE mode
crest-factor: product-case-crest_factor_1024 product-case-crest_factor_sine_1024
	$(PYTHON) dv/model/crest_factor.py --case dv/tests/cases/crest_factor_1024.json --excitation square \
	  --run $(BUILD)/cases/crest_factor_1024
	$(PYTHON) dv/model/crest_factor.py --case dv/tests/cases/crest_factor_sine_1024.json --excitation sine \
	  --run $(BUILD)/cases/crest_factor_sine_1024

# Glitch monitor target through the monitor unit, scored from the simulator's flags
glitch-target:
	@mkdir -p $(BUILD)/glitch_target
	@rm -f $(BUILD)/glitch_target/received.txt
	$(PYTHON) dv/unit/qmon/gen_vectors.py --glitch-target --out $(BUILD)/glitch_target
	$(SIM_RUN) -f dv/unit/qmon/files.f --top tb_qmon +vectors=$(BUILD)/glitch_target
	$(PYTHON) dv/unit/qmon/score_glitches.py $(BUILD)/glitch_target

# Pulse-detection figure through the capture unit, scored from the simulator's events
pulse-target:
	@mkdir -p $(BUILD)/pulse_target
	@rm -f $(BUILD)/pulse_target/received_64.txt
	$(PYTHON) dv/unit/pulse/gen_vectors.py --pulse-target --out $(BUILD)/pulse_target
	$(SIM_RUN) -f dv/unit/pulse/files.f --top tb_pulse +vectors=$(BUILD)/pulse_target +tones=64
	$(PYTHON) dv/unit/pulse/score_pulses.py $(BUILD)/pulse_target

# Monitor settings written while frames flow, judged after the run from the frames and the monitor's entries
SWITCH_CASE := monitor_settings_flowing
SWITCH_DIR := $(BUILD)/monitor_switch/$(SWITCH_CASE)

monitor-switch:
	@mkdir -p $(SWITCH_DIR)
	@rm -f $(SWITCH_DIR)/received.txt $(SWITCH_DIR)/records.txt $(SWITCH_DIR)/writes.txt
	$(PYTHON) dv/model/gen_case.py dv/tests/cases/$(SWITCH_CASE).json --out $(SWITCH_DIR)
	$(SIM_RUN) -f $(SMALL_F) -f $(MACROS_F) -f $(TB_F) --top tb_top +case=$(SWITCH_DIR)
	$(PYTHON) dv/model/check_monitor_switch.py dv/tests/cases/$(SWITCH_CASE).json $(SWITCH_DIR)

# Deliberate test fault: a copy of one case whose expected files call an event frame that the block sends
# dropped. The target passes only when the testbench fails on that frame alone.
KINDS_FAULT_CASE := capture_epoch_events_dropped
KINDS_FAULT_DIR := $(BUILD)/deliberate_faults/$(KINDS_FAULT_CASE)_kinds_fault

kinds-fault:
	@mkdir -p $(BUILD)/cases/$(KINDS_FAULT_CASE) $(dir $(KINDS_FAULT_DIR))
	$(PYTHON) dv/model/gen_case.py dv/tests/cases/$(KINDS_FAULT_CASE).json --out $(BUILD)/cases/$(KINDS_FAULT_CASE) --quiet
	$(PYTHON) dv/model/kinds_fault.py plant dv/tests/cases/$(KINDS_FAULT_CASE).json $(BUILD)/cases/$(KINDS_FAULT_CASE) \
	  $(KINDS_FAULT_DIR)
	status=0; $(SIM_RUN) -f $(SMALL_F) -f $(MACROS_F) -f $(TB_F) --top tb_top +case=$(KINDS_FAULT_DIR) \
	  > $(KINDS_FAULT_DIR)/sim.log 2>&1 || status=$$?; \
	  $(PYTHON) dv/model/kinds_fault.py judge $(KINDS_FAULT_DIR) $$status

clean:
	rm -rf $(BUILD)
