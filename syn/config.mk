export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(dir $(DESIGN_CONFIG))mkb.sdc

# a unit's reset comes from the synchronizer and is timed here
export TIME_UNIT_RESET = 1

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros behind the wrappers
MACROS := fakeram7_256x32 fakeram7_64x256 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Hold is repaired at both corners to 10 ps after the clock tree and the
# global route, and to 5 ps on the extracted wires after the detailed route,
# which then routes the repaired nets again. The hook lifts the flow's cap on
# hold buffers.
export HOLD_SLACK_MARGIN = 10
export ROUTED_HOLD_SLACK_MARGIN = 5
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))pnr_hold.tcl
export POST_GLOBAL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))pnr_hold.tcl
export POST_DETAIL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))pnr_hold.tcl

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# The glue of the adaptation and of the equalizer has more ports than a die
# of its size holds on every second track, so its pins take every track.
ifneq ($(filter $(DESIGN_NAME),mkb_eq_adapt mkb_mimo_eq),)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
