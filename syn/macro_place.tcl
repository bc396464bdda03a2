# Macro columns on the left and right core edges

# Every block instance is taken whatever its name, sorted by name so that a
# unit's macros stay together, and the list is cut where the column heights
# balance. The RAMs have all their pins on the left edge, so the left columns
# are mirrored (MY) to turn them to the core. Macros in a column stand
# GW_MACRO_GAP um apart, too little for a row of cells, so the placer finds
# no channel to legalise into. With two columns on an
# edge, the outer one faces the back of the inner one across a channel of
# GW_MACRO_CHANNEL um, wide enough for full rows of cells.

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]

# The macro pins lie on a 48 nm grid from the macro origin and the M4 tracks
# on the same grid from the die origin, so a macro y on that grid puts every
# pin on a track.
set pitch [expr {round(0.048 * $dbu)}]

proc gw_snap_down {value pitch} {
  return [expr {int(floor(double($value) / $pitch)) * $pitch}]
}

# Macros by name
set macros {}
foreach inst [$block getInsts] {
  if {[$inst isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]

# Columns per core edge, and the channel left in front of the pins of an
# outer column
set per_side 1
if {[info exists ::env(GW_MACRO_COLUMNS)] && $::env(GW_MACRO_COLUMNS) ne ""} {
  set per_side $::env(GW_MACRO_COLUMNS)
}
set channel 0
if {$per_side > 1} {
  set channel [expr {round($::env(GW_MACRO_CHANNEL) * $dbu)}]
}

# Gap between macros in a column, on the pin grid. Abutted macros leave the
# router no spacing around the pins next to the abutment.
set gap 0
if {[info exists ::env(GW_MACRO_GAP)] && $::env(GW_MACRO_GAP) ne ""} {
  set gap [expr {int(ceil($::env(GW_MACRO_GAP) * $dbu / double($pitch))) * $pitch}]
}

# Greedy fill of the sorted list into columns no higher than limit
proc gw_fill {heights limit} {
  set cuts {}
  set running 0
  set index 0
  foreach height $heights {
    if {$running + $height > $limit} {
      lappend cuts $index
      set running 0
    }
    incr running $height
    incr index
  }
  return $cuts
}

if {[llength $macros] > 0} {
  set heights {}
  set total 0
  set tallest 0
  foreach entry $macros {
    set height [expr {[[[lindex $entry 1] getMaster] getHeight] + $gap}]
    lappend heights $height
    incr total $height
    set tallest [expr {max($tallest, $height)}]
  }

  # Column split: the lowest height limit that fills no more columns than
  # there are
  set count [expr {2 * $per_side}]
  set low [expr {max($tallest, ($total + $count - 1) / $count)}]
  set high $total
  while {$low < $high} {
    set middle [expr {($low + $high) / 2}]
    if {[llength [gw_fill $heights $middle]] < $count} {
      set high $middle
    } else {
      set low [expr {$middle + 1}]
    }
  }
  set cuts [gw_fill $heights $low]

  set core_height [expr {[$core yMax] - [$core yMin]}]
  if {$low > $core_height} {
    error [format "macro columns need %.1f um of core height, the core has %.1f um" \
      [expr {double($low) / $dbu}] [expr {double($core_height) / $dbu}]]
  }

  # Left columns from the edge inwards, then right columns from the middle
  # outwards, so that neighbours in name order stay close
  set groups {}
  set first 0
  foreach cut [concat $cuts [llength $macros]] {
    lappend groups [lrange $macros $first [expr {$cut - 1}]]
    set first $cut
  }
  while {[llength $groups] < $count} {
    lappend groups {}
  }
  set columns {}
  for {set index 0} {$index < $per_side} {incr index} {
    lappend columns [list left $index [lindex $groups $index]]
  }
  for {set index [expr {$per_side - 1}]} {$index >= 0} {incr index -1} {
    lappend columns [list right $index \
      [lindex $groups [expr {2 * $per_side - 1 - $index}]]]
  }

  # Column widths, edge first
  foreach column $columns {
    lassign $column side index members
    set width 0
    foreach entry $members {
      set width [expr {max($width, [[[lindex $entry 1] getMaster] getWidth])}]
    }
    set column_width($side,$index) $width
  }

  foreach column $columns {
    lassign $column side index members
    set offset 0
    for {set outer 0} {$outer < $index} {incr outer} {
      incr offset [expr {$column_width($side,$outer) + $channel}]
    }
    set column_height 0
    foreach entry $members {
      incr column_height [[[lindex $entry 1] getMaster] getHeight]
    }
    if {[llength $members] > 1} {
      incr column_height [expr {$gap * ([llength $members] - 1)}]
    }

    # Centred on the core height
    set y [gw_snap_down [expr {[$core yMin] + ($core_height - $column_height) / 2}] $pitch]
    if {$y < [$core yMin]} {
      incr y $pitch
    }

    foreach entry $members {
      lassign $entry name inst
      set master [$inst getMaster]
      if {$side eq "left"} {
        set x [expr {[$core xMin] + $offset}]
        set orient MY
      } else {
        set x [expr {[$core xMax] - $offset - [$master getWidth]}]
        set orient R0
      }
      $inst setOrient $orient
      $inst setLocation $x $y
      $inst setPlacementStatus FIRM
      puts [format "macro %s %d %s at %.3f %.3f %s" $side $index $name \
        [expr {double($x) / $dbu}] [expr {double($y) / $dbu}] $orient]
      incr y [expr {[$master getHeight] + $gap}]
    }
    puts [format "macro column %s %d: %d macros, %.1f um high, %.1f um wide" \
      $side $index [llength $members] [expr {double($column_height) / $dbu}] \
      [expr {double($column_width($side,$index)) / $dbu}]]
  }
}
