# =============================================================================
# hold_repair.tcl : hold repair after clock tree synthesis
# =============================================================================

# The stock repair stops at a fifth more buffers. A unit whose outputs leave
# flops directly needs a delay buffer on every output to meet the 100 ps
# output hold of the pins, so this pass may add more, and legalizes after.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
check_placement -verbose
