# =============================================================================
# isl_unit.sdc : one unit synthesized alone, ASAP7 units (ps)
# =============================================================================

set period 2560

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
create_clock -name clk -period $period [get_ports clk]
set_clock_uncertainty 50 [all_clocks]

# -----------------------------------------------------------------------------
# Unit ports
# -----------------------------------------------------------------------------
# Each side of a unit border takes half of the period. Two units that meet
# the clock alone under this budget then also meet it where a combinational
# output of one feeds logic of the other.
set unit_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay  [expr {$period / 2}] -clock clk $unit_inputs
set_output_delay [expr {$period / 2}] -clock clk [all_outputs]
