# Macro columns on the left and right core edges

# Every block instance is taken whatever its name, sorted by name so that a
# unit's macros stay together, and the list is cut where the two column
# heights balance. The RAMs have all their pins on the left edge, so the left
# column is mirrored (MY) to turn them to the core. Macros in a column abut,
# which leaves no channel for the placer to legalise into.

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

if {[llength $macros] > 0} {
  set heights {}
  set total 0
  foreach entry $macros {
    set height [[[lindex $entry 1] getMaster] getHeight]
    lappend heights $height
    incr total $height
  }

  # Column split
  set best_cut 0
  set best_excess $total
  set running 0
  for {set cut 0} {$cut <= [llength $macros]} {incr cut} {
    set excess [expr {max($running, $total - $running)}]
    if {$excess < $best_excess} {
      set best_excess $excess
      set best_cut $cut
    }
    if {$cut < [llength $macros]} {
      incr running [lindex $heights $cut]
    }
  }

  set core_height [expr {[$core yMax] - [$core yMin]}]
  if {$best_excess > $core_height} {
    error [format "macro columns need %.1f um of core height, the core has %.1f um" \
      [expr {double($best_excess) / $dbu}] [expr {double($core_height) / $dbu}]]
  }

  set columns [list \
    [list left [lrange $macros 0 [expr {$best_cut - 1}]]] \
    [list right [lrange $macros $best_cut end]]]

  foreach column $columns {
    lassign $column side members
    set column_height 0
    set column_width 0
    foreach entry $members {
      set master [[lindex $entry 1] getMaster]
      incr column_height [$master getHeight]
      set column_width [expr {max($column_width, [$master getWidth])}]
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
        set x [$core xMin]
        set orient MY
      } else {
        set x [expr {[$core xMax] - [$master getWidth]}]
        set orient R0
      }
      $inst setOrient $orient
      $inst setLocation $x $y
      $inst setPlacementStatus FIRM
      puts [format "macro %s %s at %.3f %.3f %s" $side $name \
        [expr {double($x) / $dbu}] [expr {double($y) / $dbu}] $orient]
      incr y [$master getHeight]
    }
    puts [format "macro column %s: %d macros, %.1f um high, %.1f um wide" \
      $side [llength $members] [expr {double($column_height) / $dbu}] \
      [expr {double($column_width) / $dbu}]]
  }
}
