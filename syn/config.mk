# Layout of one unit of tbx_top on ASAP7

export PLATFORM = asap7
export DESIGN_NAME ?= tbx_time
export DESIGN_NICKNAME = tbx
export FLOW_VARIANT = $(DESIGN_NAME)

export SDC_FILE = $(dir $(DESIGN_CONFIG))constraints.sdc

# RAM macros
RAM_MACROS = fakeram_32x46 fakeram7_64x256 fakeram7_256x256 fakeram_256x128 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# Give the two-flop reset synchronizer a fixed die, because one sized by utilization
# is too narrow for the power straps
ifeq ($(DESIGN_NAME),tbx_reset_sync)
export DIE_AREA = 0 0 20 20
export CORE_AREA = 2 2 18 18
else
export CORE_UTILIZATION ?= 45
endif
export PLACE_DENSITY_LB_ADDON = 0.10

# Timing repair
export TNS_END_PERCENT = 100
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))repair_hold.tcl

# Repair hold in tbx_synth and tbx_crest to 30 ps rather than 0, because the joined timing
# takes the inputs of some adders in u_fft16, and of the AO21 and XOR2 cells of the meter's
# magnitudes, as switching together and lowers their hold delay by up to 21.7 ps at BC, more
# than these paths keep when the unit is timed alone
ifneq ($(filter $(DESIGN_NAME),tbx_synth tbx_crest),)
export HOLD_SLACK_MARGIN = 30
endif

# Repair hold in tbx_adcfe to 10 ps, because routing took the last few picoseconds from
# paths out of its configuration registers that met hold after global routing, and the
# routed unit missed hold at BC by 1.4 ps with a margin of 0
ifeq ($(DESIGN_NAME),tbx_adcfe)
export HOLD_SLACK_MARGIN = 10
endif

# Slack per corner and routed nets
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))report_corners.tcl
