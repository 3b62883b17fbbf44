# =============================================================================
# synth.tcl : gatesyn synthesis, path and area reports
# =============================================================================
# usage: gatesyn tools/synth.tcl BUILD_DIR TOP FILELIST SDC THREADS LIB...
lassign $argv build top flist sdc threads
set libs [lrange $argv 5 end]

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
foreach lib $libs {
    read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
set sources {}
set channel [open $flist r]
foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string index $line 0] eq "+"} {
        continue
    }
    lappend sources $line
}
close $channel

read_rtl -top $top -include rtl/include {*}$sources
set_thread_count $threads
set_design_rules -same_polarity

# Every module stays in the netlist as a group of its cells, while logic is
# still optimised across the borders, so that area can be told per unit.
set_keep_hierarchy -all -across

# Keep the port pipes' borders. Across them, registers that reset and
# configuration make equal in two ports are joined, and one register then
# drives the gate mirrors of both. The name is a pattern, so that a unit
# without port pipes gets a warning and not an error.
set_keep_hierarchy isl_port_pipe*

read_sdc $sdc

# Aim at nine tenths of the period. At the full period synthesis gives the
# slack it estimates back for area, and those paths then miss in the path
# report, which counts wires and repair more strictly.
set_layout_estimate -figures {aim 0.9}

# -----------------------------------------------------------------------------
# Build and reports
# -----------------------------------------------------------------------------
synthesize
report_cell_usage > $build/$top.stat
report_estimate -path_count 4 > $build/$top.estimate
report_checks -group_count 100 -format end > $build/$top.ends
report_checks -group_count 3 > $build/$top.paths

# Worst register endpoint of each clock, one file a clock
foreach clock [all_clocks] {
    set name [get_property $clock name]
    report_checks -to [all_registers -clock $name -data_pins] -group_count 1 -format end > $build/$top.clock_$name
}
write_netlist -flat -paths $build/$top.v
