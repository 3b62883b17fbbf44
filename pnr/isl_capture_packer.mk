# =============================================================================
# isl_capture_packer.mk : staging floorplan with macro columns
# =============================================================================

# The 32 staging macros stand in eight columns of four, two columns per
# macro column of the staging RAM, facing each other across a channel. The
# core is kept small, because every hold repair on an input grows with the
# clock tree's latency.
export CORE_UTILIZATION    = 55
export MACRO_PLACEMENT_TCL = $(PROJECT_DIR)/pnr/macro_columns.tcl
export MACRO_COLUMN_LENGTH = 4
export UNIT_PIN_ARGS       = -exclude left:* -exclude right:*
