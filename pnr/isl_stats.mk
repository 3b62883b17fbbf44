# =============================================================================
# isl_stats.mk : statistics floorplan with macro columns
# =============================================================================

# The four counter macros stand in two columns of two, each column facing a
# channel of cells, placed clear of the vertical tracks at their pin edges.
# Pins stay off the left and right edges, where macros meet the core edge.
export CORE_UTILIZATION    = 40
export MACRO_PLACEMENT_TCL = $(PROJECT_DIR)/pnr/macro_columns.tcl
export MACRO_COLUMN_LENGTH = 2
export UNIT_PIN_ARGS       = -exclude left:* -exclude right:*
