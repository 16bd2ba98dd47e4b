# layout of one unit on ASAP7, the unit's netlist given by the caller
export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

# slow corner for the repairs, fast corner for hold
export CORNER = WC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Each corner is timed in a mode of its own, set up after every step loads the design, so that
# the port clock can follow that corner's tree. CORNERS stays unset, as the flow would put both
# corners into one mode.
export TIMING_CORNERS = WC BC
PNR_MODES := $(dir $(DESIGN_CONFIG))modes.tcl
PNR_STEPS := SYNTH FLOORPLAN MACRO_PLACE TAPCELL PDN GLOBAL_PLACE_SKIP_IO IO_PLACEMENT GLOBAL_PLACE \
  RESIZE DETAIL_PLACE REPAIR_TIMING_POST_PLACE CTS GLOBAL_ROUTE DETAIL_ROUTE FILLCELL DENSITY_FILL \
  FINAL_REPORT
$(foreach step,$(PNR_STEPS),$(eval export PRE_$(step)_TCL = $(PNR_MODES)))

# register-file macros that the RAM wrapper places, at their one corner
PNR_MACROS ?=
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
# the macros' pins face one side on M4, so where they fill the die their columns get room between
ifneq ($(filter $(UNIT),crn_acq_in crn_req_br crn_xbar),)
export MACRO_PLACE_HALO = 10 2
else
export MACRO_PLACE_HALO = 2 2
endif

# In these units hold at the macros' pins and at the ports fell by as much as 13 ps from the
# estimate of global routing to the routed design, so their repairs pad hold by 20 ps.
ifneq ($(filter $(UNIT),crn_acq_in crn_req_br crn_xbar),)
export HOLD_SLACK_MARGIN = 20
endif
export GDS_ALLOW_EMPTY = fake.*

# each macro's pins onto the M4 tracks and between two M5 tracks, after the macro placer
export POST_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))macro_tracks.tcl
# and no M5 signal track just inside a macro's pin edge, once the supply grid is in
export POST_PDN_TCL = $(dir $(DESIGN_CONFIG))macro_keepout.tcl

# floorplan, with a larger die where the ports outnumber the pin sites of one at 45%, or the
# macros take most of it
ifneq ($(filter $(UNIT),crn_contain crn_regs crn_stats crn_tracker crn_acq_in crn_req_br crn_xbar),)
export CORE_UTILIZATION = 25
else
export CORE_UTILIZATION = 45
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# the units have thousands of port bits, so pins sit one track apart
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
