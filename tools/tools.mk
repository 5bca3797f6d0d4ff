# Tool commands for the team flow

SEED ?= 1
THREADS ?= 2

# Simulator
# Poppy keeps each compiled testbench in the cache folder and reuses it while every source and
# option is unchanged, so the cases of one testbench compile it once. A changed source, such as a
# mutant's, is compiled anew. Its compiler takes as many threads as it likes unless
# SIM_BUILD_THREADS caps them.
SIM := poppy sim
SIM_CACHE ?= $(BUILD)/sim-cache
SIM_BUILD_THREADS ?=
SIM_RUN = $(SIM) --threads $(THREADS) $(if $(SIM_BUILD_THREADS),--build-threads $(SIM_BUILD_THREADS)) --seed $(SEED) \
	--cache $(SIM_CACHE)
SIM_LINT = $(SIM) --lint-only
SIM_RANDOM_STATE = --two-state=random:$(SEED) --two-state-module tbx_top
SIM_VERSION := poppy --version

# Synthesis lint: no latch, loop, undriven or multiply driven net
GATE_LINT = gatesyn lint --rules chip --no-latches --portable --empty-blackboxes
GATE_LINT_MODELS = $(foreach f,$(MACRO_MODELS),--ours $(f))
SYNTH_VERSION := gatesyn --version

# Router and equivalence checker
ROUTER_EXE := /usr/local/bin/laypnr
ROUTER_VERSION := laypnr -version
EQUIV_VERSION := eqcheck --version

# Tools that CI needs on the machine
CI_TOOLS := make python3 verilator verilator_coverage slang sby yosys poppy gatesyn

.PHONY: tools-check
tools-check:
	@missing=0; for tool in $(CI_TOOLS); do \
	  if ! command -v $$tool >/dev/null 2>&1; then echo "tools-check: missing $$tool"; missing=1; fi; \
	done; \
	if [ $$missing -ne 0 ]; then echo "tools-check: cannot run without the tools above"; exit 1; fi; \
	echo "tools-check: every tool found"
