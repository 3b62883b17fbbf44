# =============================================================================
# isl_event_lane.mk : event lane floorplan with macro columns
# =============================================================================

# The 64 register-file macros stand in eight columns of eight, one column per
# source FIFO memory, and each pair of columns faces a channel of about
# 47 um. The columns block M1 to M4, so the core is 80 um higher than they
# are, and the bands above and below them carry the source FIFOs' outputs
# across to the merge. Pins stay off the left and right edges, where macros
# meet the core edge.
export CORE_UTILIZATION    =
export DIE_AREA            = 0 0 260 360
export CORE_AREA           = 2.16 2.16 257.84 357.75
export MACRO_PLACEMENT_TCL = $(PROJECT_DIR)/pnr/macro_columns.tcl
export MACRO_COLUMN_LENGTH = 8
export UNIT_PIN_ARGS       = -exclude left:* -exclude right:*

# Routing took up to 43 ps of hold slack from border input paths after the
# repair, as the routed clock tree moved their capture flops later, so the
# unit's hold repair keeps 60 ps in hand.
export HOLD_SLACK_MARGIN   = 60
