# Synthesis, layout, equivalence and gate-level targets

# Leave the default goal to the including makefile
flow_default_goal := $(.DEFAULT_GOAL)

SYNTH_DIR := $(BUILD)/synth
PNR_DIR := $(abspath $(BUILD)/pnr)
EQUIV_DIR := $(BUILD)/equivalence
GATE_DIR := $(SYNTH_DIR)/gate
FLOW_THREADS ?= 4
FLOW_HOME ?= /opt/orfs/flow
ASAP7_DIR := $(FLOW_HOME)/platforms/asap7

SYNTH_TOOL := gatesyn
EQUIV_TOOL := eqcheck

# Units of tbx_top, laid out one by one at 64 tones
PNR_UNITS ?= tbx_reset_sync tbx_qmon tbx_time tbx_csum tbx_adcfe tbx_regs tbx_pkt \
             tbx_tone tbx_demod tbx_track tbx_pulse tbx_event tbx_anly tbx_synth tbx_crest
PNR_JOBS ?= 2
PNR_NETLIST := $(abspath $(SYNTH_DIR)/small/tbx_top.v)

# Run the flow's own make alone, because under a job server it stops every unit after
# its first stage with no message
PNR_FLOW = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
           DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_DIR) \
           OPENROAD_EXE=$(ROUTER_EXE) NUM_CORES=$(FLOW_THREADS) \
           SYNTH_NETLIST_FILES=$(PNR_NETLIST)

.PHONY: synth synth-product synth-small pnr pnr-summary pnr-joined equivalence gate-sim gate-case gate-sim-routed

# Fail on a missing or negative worst slack in the timing report
SYNTH_CHECK = awk '$$1 == "worst" && $$2 == "slack" {found = 1; slack = $$3} \
  END {if (!found) {print "synth-$(1): FAIL no worst slack in summary.rpt"; exit 1} \
       if (slack < 0) {print "synth-$(1): FAIL worst slack " slack " ps"; exit 1} \
       print "synth-$(1): clock met, worst slack " slack " ps"}' $(SYNTH_DIR)/$(1)/summary.rpt

# Synthesize both builds at the slow corner
synth: synth-product synth-small

synth-product:
	@mkdir -p $(SYNTH_DIR)/product
	THREADS=$(FLOW_THREADS) $(SYNTH_TOOL) tools/synth.tcl $(RTL_F) $(SYNTH_DIR)/product 2>&1 | tee $(SYNTH_DIR)/product/synth.log; \
	  exit $${PIPESTATUS[0]}
	@cat $(SYNTH_DIR)/product/summary.rpt
	@$(call SYNTH_CHECK,product)

synth-small:
	@mkdir -p $(SYNTH_DIR)/small
	THREADS=$(FLOW_THREADS) KEEP_UNITS="$(PNR_UNITS)" $(SYNTH_TOOL) tools/synth.tcl $(SMALL_F) $(SYNTH_DIR)/small keep stages 2>&1 \
	  | tee $(SYNTH_DIR)/small/synth.log; exit $${PIPESTATUS[0]}
	@cat $(SYNTH_DIR)/small/summary.rpt
	@$(call SYNTH_CHECK,small)
	@$(call UNIT_CHECK,$(PNR_UNITS))

# Fail when a layout unit is not a module of the 64-tone netlist
UNIT_CHECK = missing=""; for unit in $(1); do \
    grep -q "^module $$unit(" $(PNR_NETLIST) || missing="$$missing $$unit"; \
  done; \
  if [ -n "$$missing" ]; then echo "flow: FAIL layout units that are no module of $(PNR_NETLIST):$$missing"; exit 1; fi; \
  echo "flow: $(words $(1)) layout units are modules of the 64-tone netlist"

$(PNR_NETLIST):
	$(MAKE) synth-small

# Lay out every unit, PNR_JOBS at a time and the largest first, then collect the results
PNR_LARGEST = tbx_synth tbx_anly tbx_demod tbx_tone tbx_track tbx_pulse tbx_regs tbx_qmon tbx_pkt tbx_event
PNR_ORDER = $(filter $(PNR_UNITS),$(PNR_LARGEST)) $(filter-out $(PNR_LARGEST),$(PNR_UNITS))

pnr: $(PNR_NETLIST)
	@echo "pnr: $(words $(PNR_UNITS)) units, $(PNR_JOBS) at a time with $(FLOW_THREADS) threads each"
	@start=$$(date +%s); \
	  printf '%s\n' $(PNR_ORDER) | xargs -P $(PNR_JOBS) -I '{}' $(MAKE) --no-print-directory pnr-'{}'; \
	  status=$$?; echo "pnr: layout runs ended after $$(( $$(date +%s) - start )) s"; \
	  if [ $$status -ne 0 ]; then echo "pnr: FAIL at least one unit did not finish its layout"; exit 1; fi
	@$(MAKE) --no-print-directory pnr-summary

# Start the flow from the gate netlist, skipping its own synthesis
pnr-%: $(PNR_NETLIST)
	@echo "pnr: $* from $(PNR_NETLIST)"
	@$(call UNIT_CHECK,$*)
	rm -rf $(foreach kind,results logs reports objects,$(PNR_DIR)/$(kind)/asap7/tbx/$*)
	@mkdir -p $(PNR_DIR)/results/asap7/tbx/$* $(PNR_DIR)/logs/asap7/tbx/$*
	cp $(PNR_NETLIST) $(PNR_DIR)/results/asap7/tbx/$*/1_2_yosys.v
	cp syn/constraints.sdc $(PNR_DIR)/results/asap7/tbx/$*/1_2_yosys.sdc
	@start=$$(date +%s); \
	  $(PNR_FLOW) DESIGN_NAME=$* \
	  -o $(PNR_DIR)/results/asap7/tbx/$*/1_2_yosys.v \
	  -o $(PNR_DIR)/results/asap7/tbx/$*/1_2_yosys.sdc \
	  $(PNR_DIR)/results/asap7/tbx/$*/6_final.v > $(PNR_DIR)/logs/asap7/tbx/$*/flow.log 2>&1 \
	  || { tail -30 $(PNR_DIR)/logs/asap7/tbx/$*/flow.log; echo "pnr: FAIL $* (log $(PNR_DIR)/logs/asap7/tbx/$*/flow.log)"; exit 1; }; \
	  for file in results/asap7/tbx/$*/6_final.v results/asap7/tbx/$*/6_final.spef \
	              reports/asap7/tbx/$*/6_nets.rpt logs/asap7/tbx/$*/6_report.json; do \
	    if [ ! -s $(PNR_DIR)/$$file ]; then echo "pnr: FAIL $* stopped early, no $$file"; exit 1; fi; \
	  done; \
	  echo "pnr: $* routed in $$(( $$(date +%s) - start )) s"

pnr-summary:
	@$(PYTHON) scripts/pnr_summary.py $(PNR_DIR) $(PNR_UNITS) --netlist $(PNR_NETLIST) | tee $(PNR_DIR)/summary.txt; \
	  exit $${PIPESTATUS[0]}

# Join the routed units under the synthesized top
ROUTED_NETLIST := $(PNR_DIR)/tbx_top_routed.v
ROUTED_UNITS := $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/results/asap7/tbx/$(unit)/6_final.v)

$(ROUTED_NETLIST): $(PNR_NETLIST) $(ROUTED_UNITS)
	awk '/^module tbx_top\(/,/^endmodule/' $(PNR_NETLIST) > $@
	cat $(ROUTED_UNITS) >> $@

# Time the routed units joined under the synthesized top, at both corners
JOINED_DIR := $(PNR_DIR)/joined
JOINED_CELLS = $(foreach group,AO_RVT_$(1)_nldm_211120.lib.gz INVBUF_RVT_$(1)_nldm_220122.lib.gz \
                 OA_RVT_$(1)_nldm_211120.lib.gz SEQ_RVT_$(1)_nldm_220123.lib SIMPLE_RVT_$(1)_nldm_211120.lib.gz,\
                 $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_$(group))

pnr-joined: $(ROUTED_NETLIST)
	@mkdir -p $(JOINED_DIR)
	@echo "pnr-joined: $(words $(PNR_UNITS)) routed units under tbx_top"
	JOINED_DIR=$(JOINED_DIR) PNR_DIR=$(PNR_DIR) JOINED_NETLIST=$(ROUTED_NETLIST) \
	  JOINED_UNITS="$(PNR_UNITS)" JOINED_SDC=$(abspath syn/constraints.sdc) \
	  JOINED_WC_LIBS="$(call JOINED_CELLS,SS) $(EQUIV_MACRO_LIBS)" \
	  JOINED_BC_LIBS="$(call JOINED_CELLS,FF) $(EQUIV_MACRO_LIBS)" \
	  $(ROUTER_EXE) -no_init -no_splash -threads $(FLOW_THREADS) -exit syn/joined_timing.tcl \
	  > $(JOINED_DIR)/joined.log 2>&1 || { tail -30 $(JOINED_DIR)/joined.log; exit 1; }
	@grep -q '^joined: done' $(JOINED_DIR)/joined.log || { tail -30 $(JOINED_DIR)/joined.log; \
	  echo "pnr-joined: the timing run stopped early"; exit 1; }
	@$(PYTHON) scripts/joined_summary.py $(JOINED_DIR) | tee $(JOINED_DIR)/summary.txt; exit $${PIPESTATUS[0]}

# Gate-level runs of top-level cases, from unknown register values
GATE_CASES ?= loopback_basic track_mode_cycle capture_events_single
GATE_NETLIST ?= $(PNR_NETLIST)
GATE_RUN ?= synth
GATE_CELLS = $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) $(ASAP7_DIR)/verilog/stdcell/empty.v

# The testbench sets CFG on tbx_top, so the netlist's top takes a parameter that it ignores.
# Run every case even when one fails, then fail if any did.
gate-sim: $(GATE_NETLIST)
	@mkdir -p $(GATE_DIR)/$(GATE_RUN)
	@echo "gate-sim: $(GATE_CASES) on $(GATE_NETLIST)"
	sed 's/^module tbx_top(/module tbx_top #(parameter CFG = 0) (/' $(GATE_NETLIST) > $(GATE_DIR)/$(GATE_RUN)/tbx_top.v
	@failed=""; for case in $(GATE_CASES); do \
	  $(MAKE) --no-print-directory gate-case GATE_CASE=$$case GATE_RUN=$(GATE_RUN) || failed="$$failed $$case"; \
	done; \
	if [ -n "$$failed" ]; then echo "gate-sim: FAIL on the $(GATE_RUN) netlist:$$failed"; exit 1; fi; \
	echo "gate-sim: $(words $(GATE_CASES)) cases pass on the $(GATE_RUN) netlist"

# The netlist has no internal record stream, so the testbench's probe of it is left out.
# The unknown-output check only reports, so its count is read from the log.
gate-case:
	@mkdir -p $(GATE_DIR)/$(GATE_RUN)/$(GATE_CASE)
	@echo "gate-sim: $(GATE_CASE) on the $(GATE_RUN) netlist"
	$(PYTHON) dv/model/gen_case.py dv/tests/cases/$(GATE_CASE).json --out $(GATE_DIR)/$(GATE_RUN)/$(GATE_CASE)
	@start=$$(date +%s); \
	  $(SIM) --threads $(FLOW_THREADS) --seed $(SEED) -nospecify +define+TBX_SMALL +define+TB_NO_RECORD_PROBE \
	  rtl/tbx_pkg.sv rtl/tbx_proto_pkg.sv $(GATE_DIR)/$(GATE_RUN)/tbx_top.v $(GATE_CELLS) \
	  -f $(MACROS_F) -f $(TB_F) dv/gate/tb_known_outputs.sv \
	  --top tb_top +case=$(GATE_DIR)/$(GATE_RUN)/$(GATE_CASE) > $(GATE_DIR)/$(GATE_RUN)/$(GATE_CASE)/sim.log 2>&1; \
	  status=$$?; log=$(GATE_DIR)/$(GATE_RUN)/$(GATE_CASE)/sim.log; tail -12 $$log; \
	  echo "gate-sim: $(GATE_CASE) ran for $$(( $$(date +%s) - start )) s"; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS tb_top $(GATE_CASE)$$' $$log; then \
	    echo "gate-sim: FAIL $(GATE_CASE), no pass line or exit $$status ($$log)"; exit 1; fi; \
	  if ! grep -Eq '^tb_known_outputs: 0 of [1-9][0-9]* cycles with an unknown control output$$' $$log; then \
	    echo "gate-sim: FAIL $(GATE_CASE), control outputs unknown or not checked ($$log)"; exit 1; fi

gate-sim-routed: $(ROUTED_NETLIST)
	$(MAKE) --no-print-directory gate-sim GATE_NETLIST=$(ROUTED_NETLIST) GATE_RUN=routed

# Equivalence of the 64-tone netlists against the RTL
EQUIV_MACRO_LIBS = $(foreach macro,fakeram_32x46 fakeram7_64x256 fakeram7_256x256 fakeram_256x128 fakeram7_2048x39,\
                     $(ASAP7_DIR)/lib/NLDM/$(macro).lib)
EQUIV_LIBS = $(foreach group,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz,\
               $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_$(group)) \
             $(EQUIV_MACRO_LIBS)
comma := ,
empty :=
space := $(empty) $(empty)

.PHONY: equivalence-synth equivalence-routed
equivalence: equivalence-synth equivalence-routed

# Write the reference of the RTL and the job, then prove it; the checker wants its
# inputs one folder below the folder it runs in.
# golden_x is dont_care because the reference holds x in a memory read and a constant
# (in/ref.findings), which the netlist may resolve to any value. control_rule is off because the
# checker pairs no register of the reference with the last flop of the reset synchronizer, which
# drives every clear, so pulses on the clears go unchecked. Neither keep_registered:
# ['@synchronizers'] nor controls: plain gives that flop a partner (exit 2 on the synthesized
# netlist after 27 and 12 minutes).
equivalence-synth: $(PNR_NETLIST)
	@mkdir -p $(EQUIV_DIR)/synth/in
	cp $(PNR_NETLIST) $(EQUIV_DIR)/synth/in/net.v
	$(MAKE) --no-print-directory equivalence-run EQUIV_RUN=synth

equivalence-routed: $(ROUTED_NETLIST)
	@mkdir -p $(EQUIV_DIR)/routed/in
	cp $(ROUTED_NETLIST) $(EQUIV_DIR)/routed/in/net.v
	$(MAKE) --no-print-directory equivalence-run EQUIV_RUN=routed

equivalence-run:
	@echo "eqcheck: $(EQUIV_RUN) netlist against the RTL"
	$(SYNTH_TOOL) ref --top tbx_top $(addprefix --lib ,$(EQUIV_MACRO_LIBS)) --threads $(FLOW_THREADS) \
	  --findings $(EQUIV_DIR)/$(EQUIV_RUN)/in/ref.findings -o $(EQUIV_DIR)/$(EQUIV_RUN)/in/ref.v -f $(SMALL_F)
	rm -rf $(EQUIV_DIR)/$(EQUIV_RUN)/in/stages
	cp -r $(SYNTH_DIR)/small/stages $(EQUIV_DIR)/$(EQUIV_RUN)/in/stages
	printf '%s\n' \
	  "input_paths:" \
	  "  - ['in/ref.v', 'in/ref.v.boxes']" \
	  "  - ['in/net.v', 'in/ref.v.boxes']" \
	  "verilog_design1_top: 'tbx_top'" \
	  "verilog_design2_top: 'tbx_top'" \
	  "liberty_files: ['$(subst $(space),'$(comma) ',$(strip $(EQUIV_LIBS)))']" \
	  "mode: replace" \
	  "golden_x: dont_care" \
	  "coarse_cells: true" \
	  "clock: ['clk']" \
	  "control_rule: off" \
	  "hints: ['in/stages']" \
	  "threads: $(FLOW_THREADS)" \
	  "budget_wall_s: 3600" \
	  "report_json: report.json" \
	  "log_file: eqcheck.log" > $(EQUIV_DIR)/$(EQUIV_RUN)/job.yaml
	@start=$$(date +%s); cd $(EQUIV_DIR)/$(EQUIV_RUN) && $(EQUIV_TOOL) --config job.yaml > run.log 2>&1; \
	  status=$$?; grep -E '(Verdict|Found difference):' run.log; \
	  echo "eqcheck: $(EQUIV_RUN) ran for $$(( $$(date +%s) - start )) s"; \
	  if [ $$status -ne 0 ] || ! grep -q 'Verdict: EQUIVALENT (exit 0)' run.log; then \
	    tail -20 run.log; echo "equivalence-$(EQUIV_RUN): FAIL, exit $$status ($(EQUIV_DIR)/$(EQUIV_RUN)/run.log)"; exit 1; fi

.DEFAULT_GOAL := $(flow_default_goal)
