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
# Pin edge against the vertical tracks
# -----------------------------------------------------------------------------
# The register-file macros carry 24 nm square pins on their edge, with power
# rails 24 nm inside them. Where a track of the layer below or above crosses
# a pin, the router drops a via on it whose metal comes too close to the
# rails, and detailed routing stalls with thousands of M4 spacing faults at
# the pin edges. Each column is therefore moved right by a few nanometres,
# until no such track runs from 8 nm outside the pin edge to 18 nm inside it.
set tech [[ord::get_db] getTech]

proc gcd {a b} {
    while {$b != 0} {
        lassign [list $b [expr {$a % $b}]] a b
    }
    return $a
}

proc pin_span {master} {
    set low  ""
    set high ""
    foreach mterm [$master getMTerms] {
        if {[$mterm getSigType] ne "SIGNAL"} {
            continue
        }
        foreach mpin [$mterm getMPins] {
            foreach box [$mpin getGeometry] {
                set layer [$box getTechLayer]
                if {$low eq "" || [$box xMin] < $low} {
                    set low [$box xMin]
                }
                if {$high eq "" || [$box xMax] > $high} {
                    set high [$box xMax]
                }
            }
        }
    }
    return [list $low $high [$layer getRoutingLevel]]
}

proc track_pitches {level} {
    set grids {}
    foreach neighbour [list [expr {$level - 1}] [expr {$level + 1}]] {
        set layer [$::tech findRoutingLayer $neighbour]
        if {$layer eq "NULL" || $layer eq ""} {
            continue
        }
        set grid [$::block findTrackGrid $layer]
        if {$grid eq "NULL" || $grid eq ""} {
            continue
        }
        set x [$grid getGridX]
        if {[llength $x] >= 2} {
            lappend grids [list [lindex $x 0] [expr {[lindex $x 1] - [lindex $x 0]}]]
        }
    }
    return $grids
}

proc track_between {grids low high} {
    foreach grid $grids {
        lassign $grid origin pitch
        set first [expr {$origin + $pitch * int(ceil(double($low - $origin) / $pitch))}]
        if {$first <= $high} {
            return 1
        }
    }
    return 0
}

# Shift of columns that abut, the first placed at x, so that every pin edge
# among them is clear of the tracks. Each column is a list of its offset
# from x and its orientation.
proc pin_shift {x columns} {
    set outside [expr {round(0.008 * $::dbu)}]
    set inside  [expr {round(0.018 * $::dbu)}]
    for {set shift 0} {$shift < [pin_shift_room]} {incr shift} {
        set clear 1
        foreach column $columns {
            lassign $column offset orientation
            set left [expr {$x + $shift + $offset}]
            if {$orientation eq "MY"} {
                set edge [expr {$left + $::macro_width - $::pin_low}]
                set low  [expr {$edge - $inside}]
                set high [expr {$edge + $outside}]
            } else {
                set edge [expr {$left + $::pin_low}]
                set low  [expr {$edge - $outside}]
                set high [expr {$edge + $inside}]
            }
            if {[track_between $::pin_grids $low $high]} {
                set clear 0
                break
            }
        }
        if {$clear} {
            return $shift
        }
    }
    error "macro_columns: no clear pin edge near x = [expr {double($x) / $::dbu}] um"
}

# The track pattern repeats after the least common multiple of the pitches
proc pin_shift_room {} {
    set room 1
    foreach grid $::pin_grids {
        set pitch [lindex $grid 1]
        set room [expr {$room / [gcd $room $pitch] * $pitch}]
    }
    return $room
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

lassign [pin_span $master] pin_low pin_high pin_level
if {$pin_high > $macro_width / 2} {
    error "macro_columns: [$master getName] has pins away from its left edge"
}
set pin_grids [track_pitches $pin_level]

set core_width  [expr {[$core xMax] - [$core xMin]}]
set core_height [expr {[$core yMax] - [$core yMin]}]
# Stacked macros keep a gap of ten M4 tracks. Where they abut, the router
# leaves a spacing fault between the lowest pin of the upper macro and the
# obstruction of the lower one at every join.
set row_gap     [expr {round(0.48 * $dbu)}]
set row_pitch   [expr {$macro_height + $row_gap}]
set per_column  [expr {($core_height + $row_gap) / $row_pitch}]
if {$per_column < 1} {
    error "macro_columns: core is lower than one macro"
}

# MACRO_COLUMN_LENGTH can cut columns to the macro rows of one memory
if {[info exists ::env(MACRO_COLUMN_LENGTH)] && $::env(MACRO_COLUMN_LENGTH) ne ""} {
    set per_column [expr {min($per_column, $::env(MACRO_COLUMN_LENGTH))}]
}
set columns  [expr {([llength $macros] + $per_column - 1) / $per_column}]
set channels [expr {($columns + 1) / 2}]
set channel_width [expr {($core_width - $columns * ($macro_width + [pin_shift_room])) / $channels}]
if {$channel_width < 10 * $dbu} {
    error "macro_columns: channels of [expr {$channel_width / $dbu}] um are too narrow"
}
set stack_height [expr {$per_column * $row_pitch - $row_gap}]
set stack_bottom [expr {[$core yMin] + ($core_height - $stack_height) / 2}]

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
    # Columns that back onto each other move together, because a sliver
    # between two macros breaks the spacing rules.
    if {$column == 0} {
        set x [expr {$x + [pin_shift $x [list [list 0 MY]]]}]
    } elseif {$column % 2 == 1} {
        set group [list [list 0 R0]]
        if {$column + 1 < $columns} {
            lappend group [list $macro_width MY]
        }
        set x [expr {$x + [pin_shift $x $group]}]
    }
    for {set row 0} {$row < $per_column} {incr row} {
        set index [expr {$column * $per_column + $row}]
        if {$index >= [llength $macros]} {
            break
        }
        set inst [lindex $macros $index]
        set y [expr {$stack_bottom + $row * $row_pitch}]
        place_macro -macro_name [$inst getName] \
            -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]] \
            -orientation $orientation
    }
    set x [expr {$x + $macro_width}]
    if {$column % 2 == 0} {
        set x [expr {$x + $channel_width}]
    }
}
