# =============================================================================
# isl_lat_corr.mk : correlator floorplan with macro columns
# =============================================================================

# The 72 register-file macros stand in eight columns of nine, one column per
# lane bank or histogram macro column, so the core is just over nine macros
# high. Pins stay off the left and right edges, where macros meet the core
# edge.
export CORE_UTILIZATION    =
export DIE_AREA            = 0 0 344 316
export CORE_AREA           = 2.16 2.16 341.84 313.74
export MACRO_PLACEMENT_TCL = $(PROJECT_DIR)/pnr/macro_columns.tcl
export UNIT_PIN_ARGS       = -exclude left:* -exclude right:*
