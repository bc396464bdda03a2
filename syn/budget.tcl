# Port budgets of every unit of gw_top, from the synthesized netlist with units kept

foreach name {GW_WC_LIBS GW_BC_LIBS GW_NETLIST GW_SDC GW_BUDGET_DIR} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "budget: $name is not set"
    exit 1
  }
}

# Platform libraries put timing groups on some output pins, and the fast
# corner's cells carry arcs that the slow corner's lack
suppress_msg 1212 1111 1140

# Both corners in one run. A pin's max arrival and slack then come from WC
# and its min arrival from BC.
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(GW_${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}
read_verilog $::env(GW_NETLIST)
link_design gw_top
read_sdc $::env(GW_SDC)

# Everything below is in tenths of a ps, so that the shares of a net add up
# exactly once they are written out
set period [expr {round([get_property [get_clocks core_clock] period] * 10)}]
set setup_span [expr {$period - $clk_setup_margin * 10}]
set hold_margin [expr {$clk_hold_margin * 10}]
set chip_max [expr {round($io_max * 10)}]
set chip_min [expr {round($io_min * 10)}]

proc finite {value} {
  return [expr {[string is double -strict $value] && abs($value) < 1e9}]
}

proc unit_of {pin} {
  set name [get_full_name $pin]
  if {[sta::Pin_is_top_level_port $pin] || [string first / $name] < 0} {
    return ""
  }
  return [lindex [split $name /] 0]
}

proc worst_of {values pick} {
  set worst ""
  foreach value $values {
    if {[finite $value] && ($worst eq "" || ($pick eq "max" ? $value > $worst : $value < $worst))} {
      set worst $value
    }
  }
  return $worst
}

# Units and their pins
set units {}
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    set name [get_full_name $cell]
    lappend units $name
    set module($name) [lindex [split [get_property $cell ref_name] \$] 0]
  }
}
if {[llength $units] == 0} {
  puts "budget: $::env(GW_NETLIST) has no units kept"
  exit 1
}

# Port cells of a unit layout. A unit laid out alone gets an input buffer
# behind the driving cell and an output buffer in front of the load on
# every port, which gw_top does not have. Each net from one unit into
# another therefore takes 120 ps on its way here (20 ps of drive, two
# buffers of about 30 ps and wire at the unit edges), half of it counted to
# the driver's share and half to the receiver's. Without it a unit that
# passes a signal on through one gate got a share of 49 ps, less than its
# own port buffers.
set crossing 1200
foreach unit $units {
  foreach pin [get_pins $unit/*] {
    if {[sta::pin_direction $pin] ne "output"} {
      continue
    }
    set net [get_nets -of_objects $pin]
    set drivers [sta::net_driver_pins $net]
    if {[llength $drivers] != 1} {
      continue
    }
    set driver [lindex $drivers 0]
    set driver_unit [unit_of $driver]
    foreach load [sta::net_load_pins $net] {
      set load_unit [unit_of $load]
      if {$load_unit eq "" || $load_unit eq $driver_unit
          || [info exists crossed([get_full_name $driver],[get_full_name $load])]} {
        continue
      }
      set crossed([get_full_name $driver],[get_full_name $load]) 1
      foreach corner {WC BC} {
        set_assigned_delay -net -max -scene $corner -from $driver -to $load [expr {$crossing / 10.0}]
      }
    }
  }
}

# Boundary time of each net that meets a unit pin.
# a is the net's latest arrival and D = T - U - (worst slack at the loads
# outside the driving unit) the longest path through the net, so that
# b = D - a is the delay after it, setup included. The net's boundary time
# is t = (a + c/2) (T - U) / D, with c the crossing above and D counting c
# for each crossing of the path, which gives every segment of a path at
# least its own delay whenever D <= T - U, and whose differences along a
# path add up to T - U. A constant never switches, so its boundary time is
# 0 and the receiver has the whole period for it. A net with no timed load
# takes b = 0, so its driver has the whole period. A net with neither is a
# constant that reaches no path in gw_top, so both its ends take a max delay
# of 0. Without that a unit that passes such a constant on as a wire would
# have no time for the wire. A constant net that also meets a gw_top port
# takes t = (T - U) / 2 instead, with the chip's figures on the port.
# A unit that only passes a net on adds one more crossing to D, which its
# input and output budgets hand to it as t_out - t_in.
set feed_allowance $crossing
set nets_seen 0
set nets_boundary 0
set nets_open 0
foreach unit $units {
  foreach pin [get_pins $unit/*] {
    set port [string range [get_full_name $pin] [string length $unit/] end]
    if {$port eq "clk"} {
      continue
    }
    set direction [sta::pin_direction $pin]
    if {$direction ni {input output}} {
      puts "budget: $unit/$port is $direction"
      exit 1
    }
    # A net that a unit passes on is two nets at the top, one each side of
    # the unit, so nets go by their driver pin
    set net [get_nets -of_objects $pin]
    set drivers [sta::net_driver_pins $net]
    set net_name [get_full_name $net]
    if {[llength $drivers] == 1} {
      set net_name [get_full_name [lindex $drivers 0]]
    }
    if {![info exists net_done($net_name)]} {
      set net_done($net_name) 1
      incr nets_seen
      set loads [sta::net_load_pins $net]
      set driver_unit ""
      set from_port 0
      set to_port 0
      if {[llength $drivers] == 1} {
        set driver [lindex $drivers 0]
        set driver_unit [unit_of $driver]
        set from_port [sta::Pin_is_top_level_port $driver]
      }
      if {$from_port} {
        # OpenSTA 3.1 crashes on the arrival property of a port, whose
        # arrival is its input delay anyway
        set arrival $io_max
        set arrival_min $io_min
      } elseif {[llength $drivers] == 1} {
        set arrival [worst_of [list [get_property $driver arrival_max_rise] \
                                    [get_property $driver arrival_max_fall]] max]
        set arrival_min [worst_of [list [get_property $driver arrival_min_rise] \
                                        [get_property $driver arrival_min_fall]] min]
      } elseif {[llength $drivers] == 0} {
        set arrival ""
        set arrival_min ""
      } else {
        puts "budget: net $net_name has [llength $drivers] drivers"
        exit 1
      }
      set slacks {}
      set feeds 0
      foreach load $loads {
        if {[sta::Pin_is_top_level_port $load]} {
          set to_port 1
          if {[finite $arrival]} {
            lappend slacks [expr {$setup_span / 10.0 - $io_max - $arrival}]
          }
        } elseif {[unit_of $load] ne $driver_unit} {
          lappend slacks [get_property $load slack_max]
        }
      }
      set slack [worst_of $slacks min]

      set net_from_port($net_name) $from_port
      set net_to_port($net_name) $to_port
      set net_driver($net_name) $driver_unit
      set net_open($net_name) [expr {$arrival eq "" && $slack eq ""}]
      if {$net_open($net_name)} {
        set t [expr {$setup_span / 2.0}]
        set length ""
        incr nets_open
      } elseif {$arrival eq ""} {
        set t 0.0
        set length ""
      } elseif {$slack eq ""} {
        set t $setup_span
        set length [expr {$arrival * 10}]
      } else {
        set length [expr {$setup_span - $slack * 10}]
        set t [expr {$length > 0 ? ($arrival * 10 + $crossing / 2) * $setup_span / $length : 0.0}]
      }
      set net_arrival($net_name) $arrival
      set net_length($net_name) $length
      set net_time($net_name) [expr {min($setup_span, max(0, round($t)))}]
      # Half the earliest arrival at BC, which the driver must keep
      set net_hold($net_name) [expr {[finite $arrival_min] ? max(0, round($arrival_min * 5)) : 0}]
    }
    lappend unit_pins($unit) [list $port $direction $net_name]
    lappend net_pins($net_name) [list $unit $port $direction]
  }
}

# A unit passes a net on when the net meets it at an input and an output
# pin and is driven outside it
foreach net_name [array names net_pins] {
  set ins {}
  set outs {}
  foreach entry $net_pins($net_name) {
    lassign $entry unit port direction
    if {$direction eq "input"} {
      lappend ins $unit
    } elseif {$unit ne $net_driver($net_name)} {
      lappend outs $unit
    }
  }
  set through {}
  foreach unit $outs {
    if {$unit in $ins} {
      lappend through $unit
    }
  }
  set net_through($net_name) $through
  set t $net_time($net_name)
  set net_time_in($net_name) $t
  set net_time_out($net_name) $t
  if {[llength $through] > 0} {
    if {[llength $through] > 1 || [llength $outs] > 1} {
      puts "budget: net $net_name passes through [join $through {, }], which the budget does not split"
      exit 1
    }
    # Split D plus one crossing for the unit that passes the net on
    set length $net_length($net_name)
    if {$length eq "" || $length <= 0} {
      set length [expr {$setup_span - $feed_allowance}]
      set arrival [expr {$t * $length / $setup_span}]
    } else {
      set arrival [expr {$net_arrival($net_name) * 10 + $crossing / 2}]
    }
    set span [expr {$length + $feed_allowance}]
    set net_time_in($net_name) [expr {min($setup_span, max(0, round($arrival * $setup_span / $span)))}]
    set net_time_out($net_name) \
      [expr {min($setup_span, max(0, round(($arrival + $feed_allowance) * $setup_span / $span)))}]
  }
}

# Budgets by unit pin. A pin on a gw_top port keeps the chip's figures, and
# a driver that also feeds other units takes the tighter of the two.
# For hold, the receiver counts on i_min (half the net's earliest arrival)
# and the driver must keep its own min delay at least i_min. OpenSTA
# requires an output's data to arrive no earlier than U_hold - (min output
# delay) after the reference edge, so the driver's min output delay is
# U_hold - i_min, and the receiver's check i_min + d_B >= hold + U_hold with
# the driver's d_A >= i_min gives d_A + d_B >= hold + U_hold, U_hold once.
# For setup both units also take U off the period, so the driver's check is
# d_A <= T - U - (T - U - t) = t and the receiver's t + d_B + setup <= T - U,
# which together give d_A + d_B + setup <= T - U, U once.
foreach unit $units {
  foreach entry $unit_pins($unit) {
    lassign $entry port direction net_name
    set passed [expr {$unit in $net_through($net_name)}]
    if {$direction eq "input"} {
      if {$net_from_port($net_name)} {
        set delay_max $chip_max
        set delay_min $chip_min
      } else {
        set delay_max [expr {$passed ? $net_time_in($net_name) : $net_time_out($net_name)}]
        set delay_min $net_hold($net_name)
      }
    } else {
      set t [expr {$passed ? $net_time_out($net_name) : $net_time_in($net_name)}]
      set delay_max [expr {$setup_span - $t}]
      set delay_min [expr {$hold_margin - $net_hold($net_name)}]
      if {$net_to_port($net_name)} {
        set delay_max [expr {max($delay_max, $chip_max)}]
        set delay_min [expr {min($delay_min, $chip_min)}]
      }
    }
    if {$net_open($net_name) && !$net_from_port($net_name) && !$net_to_port($net_name)} {
      set delay_max 0
    }
    set budget($unit,$direction,$port) [list $delay_max $delay_min]
  }
}

proc ps {tenths} {
  return [format %.1f [expr {$tenths / 10.0}]]
}

# One fragment per unit
file mkdir $::env(GW_BUDGET_DIR)
foreach unit $units {
  set handle [open [file join $::env(GW_BUDGET_DIR) $module($unit).tcl] w]
  puts $handle "# Port budgets of $module($unit), max and min delay in ps, written by syn/budget.tcl"
  foreach entry [lsort -dictionary -index 0 $unit_pins($unit)] {
    lassign $entry port direction
    lassign $budget($unit,$direction,$port) delay_max delay_min
    puts $handle [list set port_budget($direction,$port) [list [ps $delay_max] [ps $delay_min]]]
  }
  close $handle
}

# Additivity. On every net between two units, each output pin and each input
# pin of another unit must leave the path between them T - U or more, with
# exactly T - U where one drives the other directly.
set pairs 0
set exact 0
set violations 0
set least ""
foreach net_name [array names net_pins] {
  if {$net_from_port($net_name) || $net_open($net_name)} {
    continue
  }
  set outs {}
  set ins {}
  foreach entry $net_pins($net_name) {
    lassign $entry unit port direction
    lassign $budget($unit,$direction,$port) delay_max delay_min
    if {$direction eq "output"} {
      lappend outs [list $unit $port $delay_max $delay_min]
    } else {
      lappend ins [list $unit $port $delay_max $delay_min]
    }
  }
  if {[llength $outs] == 0 || [llength $ins] == 0} {
    continue
  }
  incr nets_boundary
  foreach out $outs {
    lassign $out out_unit out_port out_max out_min
    foreach in $ins {
      lassign $in in_unit in_port in_max in_min
      if {$in_unit eq $out_unit} {
        continue
      }
      incr pairs
      set sum [expr {$out_max + $in_max}]
      set hold_sum [expr {$out_min + $in_min}]
      if {$sum == $setup_span} {
        incr exact
      }
      if {$sum < $setup_span || $hold_sum > $hold_margin} {
        incr violations
        if {$violations <= 10} {
          puts "budget: $out_unit/$out_port -> $in_unit/$in_port: max [ps $out_max] + [ps $in_max],\
            min [ps $out_min] + [ps $in_min]"
        }
      }
      if {$net_length($net_name) eq "" || $net_arrival($net_name) eq ""} {
        continue
      }
      foreach {share where} [list [expr {$setup_span - $out_max}] "$out_unit/$out_port" \
                                  [expr {$setup_span - $in_max}] "$in_unit/$in_port"] {
        if {$least eq "" || $share < [lindex $least 0]} {
          set least [list $share $where]
        }
      }
    }
  }
}
puts "budget: T - U = [ps $setup_span] ps, U_hold = [ps $hold_margin] ps"
puts "budget: [llength $units] units, $nets_seen nets at unit pins, $nets_boundary between units,\
  $nets_open of them with no path through"
puts "budget: $pairs driver and receiver pin pairs, $exact with max delays adding up to exactly T - U,\
  [expr {$pairs - $exact}] with more, $violations under T - U or over U_hold"
if {$least ne ""} {
  puts "budget: smallest share of a unit at a boundary [ps [lindex $least 0]] ps, at [lindex $least 1]"
}
if {$violations > 0} {
  puts "budget: the budgets do not add up"
  exit 1
}
puts "budget: fragments in $::env(GW_BUDGET_DIR)"
exit 0
