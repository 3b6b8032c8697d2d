# Layout unit flow setup

APL_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/../..)
APL_UNITS_FILE := $(APL_ROOT)/syn/units.txt

# Look up the unit row
# A row gives the name, build, module and instance path, then either a bare list of registered
# input prefixes or key=value fields (registered=, parts=).
APL_ROW := $(shell awk -v unit=$(APL_UNIT) '!/^\#/ && $$1 == unit' $(APL_UNITS_FILE))
ifeq ($(strip $(APL_ROW)),)
  $(error layout unit '$(APL_UNIT)' is not in syn/units.txt)
endif
APL_FIELDS := $(wordlist 5,$(words $(APL_ROW)),$(APL_ROW))
export APL_REGISTERED_INPUTS := $(strip $(filter-out %=%,$(APL_FIELDS)) \
  $(patsubst registered=%,%,$(filter registered=%,$(APL_FIELDS))))

# Take the part outputs that leave a flop, as listed at extraction
# The parts of a unit are cut out, and their pins are ports of the unit.
APL_UNIT_DIR := $(APL_ROOT)/build/pnr/$(APL_UNIT)
export APL_REGISTERED_PORTS := $(strip $(file < $(APL_UNIT_DIR)/registered.txt))

export PLATFORM = asap7
export DESIGN_NAME = $(word 3,$(APL_ROW))
export DESIGN_NICKNAME = $(APL_UNIT)
export VERILOG_FILES = $(APL_UNIT_DIR)/$(DESIGN_NAME).v
export SDC_FILE = $(APL_ROOT)/syn/pnr/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Fakeram macros of the RAM wrappers
APL_MACROS := $(patsubst macros/%.sv,%,$(filter macros/%,$(file < $(APL_ROOT)/rtl/apl_macros.f)))
export ADDITIONAL_LEFS = $(APL_MACROS:%=$(FLOW_HOME)/platforms/asap7/lef/%.lef)
export ADDITIONAL_LIBS = $(APL_MACROS:%=$(FLOW_HOME)/platforms/asap7/lib/NLDM/%.lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
APL_UTILIZATION := 40

# Give a unit with little logic a fixed die of 12 µm on a side
# A core sized by utilization for a few dozen cells leaves no room for the tap cells and the
# placer's density bound. The synthesized area is known from the floorplan step on.
APL_CORE_SIDE := 12
APL_SYNTH_AREA := $(shell awk '/Chip area for module/ { print $$NF }' \
  $(WORK_HOME)/reports/$(PLATFORM)/$(APL_UNIT)/base/synth_stat.txt 2>/dev/null)
APL_SMALL := $(if $(APL_SYNTH_AREA),$(shell awk 'BEGIN { if ($(APL_SYNTH_AREA) * 100 < \
  $(APL_UTILIZATION) * ($(APL_CORE_SIDE) - 2) ^ 2) print 1 }'))
ifeq ($(APL_SMALL),1)
  export DIE_AREA = 0 0 $(APL_CORE_SIDE) $(APL_CORE_SIDE)
  export CORE_AREA = 1 1 $(shell expr $(APL_CORE_SIDE) - 1) $(shell expr $(APL_CORE_SIDE) - 1)
else
  export CORE_UTILIZATION ?= $(APL_UTILIZATION)
endif
export PLACE_DENSITY_LB_ADDON ?= 0.20

# Overfix hold, because the routed parasitics add a few picoseconds to the estimate at the
# slow corner
export HOLD_SLACK_MARGIN ?= 10

# Report slack per corner and unrouted nets
export POST_FINAL_REPORT_TCL = $(APL_ROOT)/syn/pnr/signoff.tcl
