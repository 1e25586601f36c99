# ============================================================================
# config.mk : layout settings of one block on ASAP7
# ============================================================================

# UNIT names the run, UNIT_TOP its module and SYNTH_NETLIST_FILES its
# synthesized netlist. All three are given on the command line.
PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM         = asap7
export DESIGN_NAME      = $(or $(UNIT_TOP),$(UNIT))
export DESIGN_NICKNAME  = $(UNIT)
export VERILOG_FILES    = $(SYNTH_NETLIST_FILES)
export SDC_FILE         = $(PROJECT_DIR)/syn/amr_block.sdc

# ============================================================================
# Corners
# ============================================================================

export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Macros
# ============================================================================

# The memory macros are those that the netlist instantiates.
UNIT_MACROS            := $(sort $(shell grep -oE '^ *fake(ram|regfile)[0-9a-z_]+ ' \
                            $(SYNTH_NETLIST_FILES) 2>/dev/null))

# The register file abstracts leave a 0.1 um strip of M4 open along the pin
# edge. The router reaches the pins through it and leaves spacing faults
# and shorts, so the flow reads copies whose M4 obstruction covers the whole
# macro, as the single-port abstracts do.
MACRO_LEF_DIR          := $(WORK_HOME)/lef
$(shell mkdir -p $(MACRO_LEF_DIR))
$(foreach macro,$(filter fakeregfile%,$(UNIT_MACROS)),$(shell \
  awk '/^  SIZE/ { width = $$2 } /^  OBS/ { obs = 1 } \
       obs && /^    RECT 0\.1 0 / { $$0 = "    RECT 0 0 " width " " $$5 " ;" } { print }' \
    $(FLOW_HOME)/platforms/asap7/lef/$(macro).lef > $(MACRO_LEF_DIR)/$(macro).lef))

macro_lef               = $(if $(filter fakeregfile%,$(1)),$(MACRO_LEF_DIR),$(PLATFORM_DIR)/lef)/$(1).lef

export ADDITIONAL_LEFS  = $(foreach macro,$(UNIT_MACROS),$(call macro_lef,$(macro)))
export ADDITIONAL_LIBS  = $(foreach macro,$(UNIT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# ============================================================================
# Floorplan and placement
# ============================================================================

export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60

# ============================================================================
# Timing repair
# ============================================================================

# Reset recovery and removal are timed from clock tree synthesis on, once
# placement has buffered the reset nets, so that its repair and every later
# step see them.
export PRE_CTS_TCL = $(PROJECT_DIR)/pnr/reset_timing.tcl

# Hold is repaired on the estimate of global routing. A margin of 20 ps
# keeps it met once the detailed routes are extracted, which moved
# macro data pins by a few picoseconds.
export HOLD_SLACK_MARGIN ?= 20
