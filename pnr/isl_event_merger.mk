# =============================================================================
# isl_event_merger.mk : merger floorplan with macro columns
# =============================================================================

# The 64 register-file macros stand in eight columns of eight, one column per
# macro column of a port's descriptor FIFO, so the core is just over eight
# macros high. Each pair of columns faces a channel of about 20 um. Pins stay
# off the left and right edges, where macros meet the core edge.
export CORE_UTILIZATION    =
export DIE_AREA            = 0 0 152 278
export CORE_AREA           = 2.16 2.16 149.84 275.67
export MACRO_PLACEMENT_TCL = $(PROJECT_DIR)/pnr/macro_columns.tcl
export MACRO_COLUMN_LENGTH = 8
export UNIT_PIN_ARGS       = -exclude left:* -exclude right:*

# Every border input needs hold buffers, and routing took up to 22 ps of hold
# slack from such a path after the repair, so the repair keeps 30 ps in hand.
export HOLD_SLACK_MARGIN   = 30
