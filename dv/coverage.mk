# Coverage in Verilator

COV_DIR := $(BUILD)/coverage
COV_JOBS ?= $(shell nproc)
COV_GROUPS ?= $(shell nproc)
COV_MINIMUM ?= 90
COV_VERILATOR = verilator --cc --exe --main --timing --assert --coverage-line --coverage-user -Wno-fatal \
	--x-initial unique --verilate-jobs 1 --output-groups $(COV_GROUPS)
COV_ENV := PYTHONDONTWRITEBYTECODE=1 OMP_NUM_THREADS=1 OPENBLAS_NUM_THREADS=1

# Compile the register testbench's model at -O0. Its test tasks, inlined at every call, give about
# 37 MB of C++, which took 629 s of CPU to compile at -O1 and 209 s at -O0, for a run of 5 s and
# 21 s. The coverage points are Verilator's own and the same at every level of the compiler.
COV_CXX_OPT_unit-regs := OPT_FAST=-O0

# Start the longest builds and runs first
COV_FIRST_UNITS := regs demod tone track

# Start every variable from a random value on a fixed seed, not from zero
COV_SEED ?= 1
COV_RANDOM = +verilator+rand+reset+2 +verilator+seed+$(COV_SEED)

# Cases for a 1,024-tone build cannot run on the 64-tone testbench
COV_WIDE = $(basename $(notdir $(shell grep -lE '"tones": *1024\b' dv/tests/cases/*.json)))
COV_CASES = $(filter-out $(COV_WIDE),$(TOP_CASES))
COV_SKIPPED = $(filter-out $(COV_CASES) noise_floor%,$(CASES))
COV_RUNS = $(addprefix cov-unit-,$(filter $(COV_FIRST_UNITS),$(UNITS))) $(addprefix cov-case-,$(COV_CASES)) \
	$(addprefix cov-unit-,$(filter-out $(COV_FIRST_UNITS),$(UNITS)))

# Share the job server of a calling make, or start one
COV_PARALLEL = $(if $(findstring --jobserver,$(MAKEFLAGS)),,-j$(COV_JOBS))

.PHONY: coverage coverage-report cov-build-top

# Build each testbench once, run each test as soon as its build is done, merge and check
coverage:
	@echo "coverage: $(words $(COV_CASES)) top-level cases and $(words $(UNITS)) unit tests"
	@if [ -n "$(COV_SKIPPED)" ]; then echo "coverage: skipping $(COV_SKIPPED), built for 1,024 tones"; fi
	@rm -rf $(COV_DIR)/data $(COV_DIR)/logs $(COV_DIR)/cases $(COV_DIR)/unit $(COV_DIR)/coverage.* $(COV_DIR)/annotated
	@mkdir -p $(COV_DIR)/data $(COV_DIR)/logs
	+@$(MAKE) --no-print-directory -k $(COV_PARALLEL) $(COV_RUNS)
	@$(MAKE) --no-print-directory coverage-report COV_RUN_COUNT=$(words $(COV_RUNS))

# Merge the runs and check the figures
# The count of runs comes from the coverage target when it calls this one, so that a case file
# added while the runs go is not awaited.
COV_RUN_COUNT ?= $(words $(COV_RUNS))

coverage-report:
	@found=$$(ls $(COV_DIR)/data/*.dat 2>/dev/null | wc -l); \
	if [ "$$found" -ne $(COV_RUN_COUNT) ]; then \
	  echo "coverage: $$found of $(COV_RUN_COUNT) runs left coverage data"; exit 1; \
	fi; \
	echo "coverage: merging $$found runs"
	@verilator_coverage --write $(COV_DIR)/coverage.dat --write-info $(COV_DIR)/coverage.info $(COV_DIR)/data/*.dat
	@verilator_coverage --annotate $(COV_DIR)/annotated $(COV_DIR)/coverage.dat > $(COV_DIR)/logs/annotate.log
	@echo "coverage: annotated sources in $(COV_DIR)/annotated"
	$(PYTHON) scripts/coverage_report.py $(COV_DIR)/coverage.dat --minimum $(COV_MINIMUM) --missed

# Build one testbench: name, file arguments, top module
# The model's C++ is compiled by a make under this one, so that its jobs share the job server.
define cov_build
	@mkdir -p $(COV_DIR)/logs $(COV_DIR)/obj/$(1)
	@echo "coverage: building $(3)"
	+@start=$$SECONDS; log=$(COV_DIR)/logs/build-$(1).log; \
	if $(COV_VERILATOR) $(2) --top-module $(3) --Mdir $(COV_DIR)/obj/$(1) -o V$(3) > $$log 2>&1 \
	    && $(MAKE) --no-print-directory -C $(COV_DIR)/obj/$(1) -f V$(3).mk $(COV_CXX_OPT_$(1)) >> $$log 2>&1; then \
	  echo "coverage: built $(3) in $$((SECONDS - start)) s"; \
	else \
	  tail -n 20 $$log; \
	  echo "coverage: build of $(3) failed, log $$log"; exit 1; \
	fi
endef

# Run one test: name, command that prepares it, simulation arguments
# A run counts only when it prints its PASS line, and a failed run leaves no data.
define cov_run
	@mkdir -p $(COV_DIR)/data $(COV_DIR)/logs
	@export $(COV_ENV); start=$$SECONDS; log=$(COV_DIR)/logs/$(1).log; data=$(COV_DIR)/data/$(1).dat; \
	if { $(2) && $(3) +verilator+coverage+file+$$data; } > $$log 2>&1 \
	    && grep -q '^PASS ' $$log; then \
	  echo "coverage: PASS $(1) ($$((SECONDS - start)) s)"; \
	else \
	  rm -f $$data; tail -n 15 $$log; \
	  echo "coverage: FAIL $(1), log $$log"; exit 1; \
	fi
endef

cov-build-top:
	$(call cov_build,top,-f $(SMALL_F) -f $(MACROS_F) -f $(TB_F),tb_top)

cov-build-unit-%:
	$(call cov_build,unit-$*,-f dv/unit/$*/files.f,tb_$*)

cov-case-%: cov-build-top
	$(call cov_run,case-$*,$(PYTHON) dv/model/gen_case.py dv/tests/cases/$*.json --out $(COV_DIR)/cases/$*,\
	  $(COV_DIR)/obj/top/Vtb_top $(COV_RANDOM) +case=$(COV_DIR)/cases/$*)

cov-unit-%: cov-build-unit-%
	$(call cov_run,unit-$*,mkdir -p $(COV_DIR)/unit/$* && \
	  { [ ! -f dv/unit/$*/gen_vectors.py ] || $(PYTHON) dv/unit/$*/gen_vectors.py --out $(COV_DIR)/unit/$*; },\
	  $(COV_DIR)/obj/unit-$*/Vtb_$* $(COV_RANDOM) +vectors=$(COV_DIR)/unit/$*)
