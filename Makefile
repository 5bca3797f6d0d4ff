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
PRODUCT_CASES := $(filter noise_floor %_1024,$(CASES))
TOP_CASES := $(filter-out $(PRODUCT_CASES),$(CASES))

# Assertions sample the synchronized reset in disable iff, which Verilator reports as a
# reset net used synchronously; no logic uses it that way.
VERILATOR_LINT := verilator --lint-only -Wall -Wno-SYNCASYNCNET --quiet-stats
SLANG := slang --quiet

.PHONY: help lint test elab model-test noise-floor mutants clean

help:
	@echo "targets: lint test elab coverage formal mutants model-test noise-floor unit-<name> case-<name> product-case-<name>"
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
	$(PYTHON) scripts/run_suite.py --known dv/known_issues.txt model-test $(addprefix unit-,$(UNITS)) \
	  $(addprefix case-,$(TOP_CASES)) $(addprefix product-case-,$(filter-out noise_floor,$(PRODUCT_CASES))) noise-floor

model-test:
	$(PYTHON) -m pytest -q dv/model/tests

unit-%:
	@mkdir -p $(BUILD)/unit/$*
	@if [ -f dv/unit/$*/gen_vectors.py ]; then $(PYTHON) dv/unit/$*/gen_vectors.py --out $(BUILD)/unit/$*; fi
	$(SIM_RUN) -f dv/unit/$*/files.f --top tb_$* +vectors=$(BUILD)/unit/$*

case-%:
	@mkdir -p $(BUILD)/cases/$*
	$(PYTHON) dv/model/gen_case.py dv/tests/cases/$*.json --out $(BUILD)/cases/$*
	$(SIM_RUN) -f $(SMALL_F) -f $(MACROS_F) -f $(TB_F) --top tb_top +case=$(BUILD)/cases/$*

# Compile checks: both builds of the design, then the testbench
build-design:
	$(SLANG) -f $(RTL_F) $(MACRO_MODELS) --top tbx_top
	$(SLANG) -f $(SMALL_F) $(MACRO_MODELS) --top tbx_top

build-unit-%: build-design
	$(SIM_LINT) -f dv/unit/$*/files.f --top tb_$*

build-case-%: build-design
	$(SIM_LINT) -f $(SMALL_F) -f $(MACROS_F) -f $(TB_F) --top tb_top

# One-line RTL faults against their tests
mutants:
	$(PYTHON) scripts/run_mutants.py

product-case-%:
	@mkdir -p $(BUILD)/cases/$*
	$(PYTHON) dv/model/gen_case.py dv/tests/cases/$*.json --out $(BUILD)/cases/$*
	$(SIM_RUN) +define+TBX_TONES=1024 -f $(RTL_F) -f $(MACROS_F) -f $(TB_F) --top tb_top +case=$(BUILD)/cases/$*

# Noise floor at 1,024 tones, scored against the float64 chain
noise-floor: product-case-noise_floor
	$(PYTHON) dv/model/noise_floor.py --case dv/tests/cases/noise_floor.json --frames $(BUILD)/cases/noise_floor/received.txt

clean:
	rm -rf $(BUILD)
