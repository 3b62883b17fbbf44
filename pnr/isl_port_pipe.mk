# =============================================================================
# isl_port_pipe.mk : port pipe floorplan with macro columns
# =============================================================================

# The 20 RAM macros stand in five columns of four, one column per gate list,
# close table or record buffer column, and each column faces a channel.
# Pins stay off the left and right edges, where macros meet the core edge.
export CORE_UTILIZATION    = 50
export MACRO_PLACEMENT_TCL = $(PROJECT_DIR)/pnr/macro_columns.tcl
export MACRO_COLUMN_LENGTH = 4
export UNIT_PIN_ARGS       = -exclude left:* -exclude right:*
