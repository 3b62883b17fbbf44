# =============================================================================
# config.mk : layout settings for one unit on ASAP7
# =============================================================================
# UNIT, UNIT_NETLIST and PROJECT_DIR come from the project's Makefile.

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM            = asap7
export DESIGN_NAME         = $(UNIT)
export DESIGN_NICKNAME     = $(UNIT)
export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export SDC_FILE            = $(PROJECT_DIR)/syn/isl_tsn_analyzer.sdc

# -----------------------------------------------------------------------------
# Memory macros
# -----------------------------------------------------------------------------
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
# The macros have one timing view, so both corners read it.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Unit settings
# -----------------------------------------------------------------------------
# A unit with many macros brings its own floorplan and macro placement in
# pnr/<unit>.mk, read ahead of the defaults below.
-include $(PROJECT_DIR)/pnr/$(UNIT).mk

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
export TNS_END_PERCENT   = 100

# Units such as the register slave have more ports than the die edge holds at
# every second track, so pins may take every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks $(UNIT_PIN_ARGS)

# Hold is repaired with margin before detailed routing, because the routed
# wires can take a few picoseconds from a hold path at the fast corner.
export HOLD_SLACK_MARGIN ?= 20
export POST_CTS_TCL       = $(PROJECT_DIR)/pnr/hold_repair.tcl
