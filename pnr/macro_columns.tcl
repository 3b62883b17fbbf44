# =============================================================================
# macro_columns.tcl : memory macros in columns beside routing channels
# =============================================================================

# The memory macros have every pin on one side edge. Columns are mirrored in
# turn, so that two pin edges face each other across a channel of cells and
# the back edges of the next two columns abut. Columns fill in order of
# memory, macro column and macro row, so each memory stays in one stretch.

set block  [ord::get_db_block]
set dbu    [$block getDbUnitsPerMicron]
set core   [$block getCoreArea]

# -----------------------------------------------------------------------------
# Macros in memory order
# -----------------------------------------------------------------------------
proc macro_order_key {name} {
    if {[regexp {^(.*)g_row\\?\[(\d+)\\?\]\.g_col\\?\[(\d+)\\?\](.*)$} $name -> head row col tail]} {
        return [format "%s col%04d row%04d %s" $head $col $row $tail]
    }
    return $name
}

set keyed {}
foreach inst [$block getInsts] {
    if {[[$inst getMaster] isBlock]} {
        lappend keyed [list [macro_order_key [$inst getName]] $inst]
    }
}
set macros {}
foreach pair [lsort -dictionary -index 0 $keyed] {
    lappend macros [lindex $pair 1]
}
if {[llength $macros] == 0} {
    puts "macro_columns: no macros"
    return
}

# -----------------------------------------------------------------------------
# Column geometry
# -----------------------------------------------------------------------------
set master       [[lindex $macros 0] getMaster]
set macro_width  [$master getWidth]
set macro_height [$master getHeight]
foreach inst $macros {
    set other [$inst getMaster]
    if {[$other getWidth] != $macro_width || [$other getHeight] != $macro_height} {
        error "macro_columns: macros differ in size ([$other getName])"
    }
}

set core_width  [expr {[$core xMax] - [$core xMin]}]
set core_height [expr {[$core yMax] - [$core yMin]}]
set per_column  [expr {$core_height / $macro_height}]
if {$per_column < 1} {
    error "macro_columns: core is lower than one macro"
}

# MACRO_COLUMN_LENGTH can cut columns to the macro rows of one memory
if {[info exists ::env(MACRO_COLUMN_LENGTH)] && $::env(MACRO_COLUMN_LENGTH) ne ""} {
    set per_column [expr {min($per_column, $::env(MACRO_COLUMN_LENGTH))}]
}
set columns  [expr {([llength $macros] + $per_column - 1) / $per_column}]
set channels [expr {($columns + 1) / 2}]
set channel_width [expr {($core_width - $columns * $macro_width) / $channels}]
if {$channel_width < 10 * $dbu} {
    error "macro_columns: channels of [expr {$channel_width / $dbu}] um are too narrow"
}
set stack_bottom [expr {[$core yMin] + ($core_height - $per_column * $macro_height) / 2}]

puts [format "macro_columns: %d macros, %d columns of up to %d, channels of %.1f um" \
          [llength $macros] $columns $per_column [expr {double($channel_width) / $dbu}]]

# -----------------------------------------------------------------------------
# Placement
# -----------------------------------------------------------------------------
# Even columns are mirrored (pins to the right), odd columns are not (pins
# to the left). A channel follows every even column.
set x [$core xMin]
for {set column 0} {$column < $columns} {incr column} {
    set orientation [expr {$column % 2 == 0 ? "MY" : "R0"}]
    for {set row 0} {$row < $per_column} {incr row} {
        set index [expr {$column * $per_column + $row}]
        if {$index >= [llength $macros]} {
            break
        }
        set inst [lindex $macros $index]
        set y [expr {$stack_bottom + $row * $macro_height}]
        place_macro -macro_name [$inst getName] \
            -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]] \
            -orientation $orientation
    }
    set x [expr {$x + $macro_width}]
    if {$column % 2 == 0} {
        set x [expr {$x + $channel_width}]
    }
}
