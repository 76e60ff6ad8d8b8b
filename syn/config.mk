# Layout of one unit of the reduced build; UNIT and UNIT_NETLIST come from the caller
SYN_DIR := $(dir $(DESIGN_CONFIG))
include $(SYN_DIR)asap7.mk

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export SDC_FILE = $(SYN_DIR)snk_top.sdc

# Both corners are timed and repaired; WC sets the cells' default timing
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros
export ADDITIONAL_LEFS = $(ASAP7_MACRO_LEFS)
export ADDITIONAL_LIBS = $(ASAP7_MACRO_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and repair
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY ?= 0.55
export TNS_END_PERCENT = 100
# The last hold repair works on global-route estimates. At 10 ps the scratchpad
# ended 15.6 ps short of hold at BC after detailed routing.
export HOLD_SLACK_MARGIN = 40
export POST_CTS_TCL = $(SYN_DIR)post_cts.tcl

# The scratchpad places its own macros, half-bank by half-bank. Its hold
# margin is wider because its detailed routes lost up to 56 ps of the hold
# slack that the last repair saw on global-route estimates.
ifeq ($(UNIT),snk_spad)
export MACRO_PLACEMENT_TCL = $(SYN_DIR)spad_macros.tcl
export HOLD_SLACK_MARGIN = 80
endif
