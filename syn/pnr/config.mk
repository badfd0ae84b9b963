# Layout of one unit

# Take the unit, its netlist and its macros from the caller
export PLATFORM         = asap7
export DESIGN_NAME      = $(PNR_TOP)
export DESIGN_NICKNAME  = $(PNR_NAME)
export SDC_FILE         = $(PNR_SDC)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES    = $(PNR_NETLIST)

# Time setup and hold at the slow and fast corners
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Add the RAM macros that the netlist places. The platform gives one Liberty
# file for each, so both corners read the same one.
PNR_CONFIG_DIR          := $(dir $(lastword $(MAKEFILE_LIST)))
export ADDITIONAL_LEFS += $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS += $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO ?= 5 5
export GDS_ALLOW_EMPTY  = fake.*

# Size the die from the cell area. A unit with many ports on little logic
# (the result merge of a large group has over 3,000) needs more edge than
# its area gives, so its core side is set from the pins at 0.125 um each.
PNR_PIN_SIDE := $(shell echo "$(PNR_PINS) $(PNR_AREA)" | \
  awk 'NF == 2 { pin = $$1 * 0.125 / 4; cell = sqrt($$2 / 0.4); \
    if (pin > cell) printf "%.0f %.0f", pin + 2, pin + 4 }')
ifneq ($(PNR_PIN_SIDE),)
export CORE_AREA          = 2 2 $(word 1,$(PNR_PIN_SIDE)) $(word 1,$(PNR_PIN_SIDE))
export DIE_AREA           = 0 0 $(word 2,$(PNR_PIN_SIDE)) $(word 2,$(PNR_PIN_SIDE))
else ifeq ($(PNR_TOP)$(findstring fakeregfile_128x64,$(PNR_MACROS)),nmb_repairfakeregfile_128x64)
# The large repair unit's image takes three register files on little logic, and
# at 40% the router leaves shorts along their pin edges
export CORE_UTILIZATION  ?= 30
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
else
export CORE_UTILIZATION  ?= 40
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
endif
export PLACE_DENSITY     ?= 0.60

# Write the corner reports after the final timing
export POST_FINAL_REPORT_TCL = $(abspath $(PNR_CONFIG_DIR)/corners.tcl)
