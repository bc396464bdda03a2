# Ready paths between the units of gw_top, for yosys -c

set rtl_f   $::env(GW_RTL_F)
set macro_f $::env(GW_MACRO_F)
set work    $::env(GW_WORK)
set params  $::env(GW_PARAMS)
set least   $::env(GW_READIES)

set units {regs desc rdma pad sched round keccak result decomp mult tile fenc wdma logup}
set seq_types {$_*DFF* $_DLATCH* $mem* fakeram* fakeregfile*}

# Names of the objects in a selection, without the module
proc sel {args} {
  global work
  set file $work/selection.txt
  yosys select -write $file {*}$args
  set handle [open $file]
  set text [read $handle]
  close $handle
  set names {}
  foreach line [split $text "\n"] {
    if {$line ne ""} {
      lappend names [regsub {^[^/]*/} $line ""]
    }
  }
  return $names
}

proc count {args} {
  return [llength [sel {*}$args]]
}

# Design
set blackboxes {}
foreach path [split [string trim [exec cat $macro_f]] "\n"] {
  lappend blackboxes --blackboxed-module [file rootname [file tail $path]]
}
yosys read_slang -D SYNTHESIS --ignore-assertions {*}$blackboxes -f $rtl_f -f $macro_f --top gw_top \
  {*}$params
yosys hierarchy -check -top gw_top
yosys proc
yosys flatten
yosys opt_expr
yosys opt_clean

# The batch configuration and rst_n are left out. Every unit reads them, and
# they hold still for a batch.
yosys expose -cut w:cfg.* w:rst_n

# One bit a wire and a cell, so that the cones follow single nets
yosys memory -nomap
yosys simplemap
yosys splitnets
yosys opt_clean

# Objects of each unit: cells by source file, the RAM wrappers' cells by the
# unit's nets they drive, and the cells of its skid buffers
set seq_sel {}
foreach type $seq_types {
  lappend seq_sel t:$type
}
for {set i 1} {$i < [llength $seq_types]} {incr i} {
  lappend seq_sel %u
}
yosys select -set seq {*}$seq_sel
yosys select -set macros t:fakeram* t:fakeregfile* %u
yosys select -set skid a:src=*rtl/gw_skid.sv*
yosys select -set global w:clk w:rst_n w:cfg.* %u
foreach unit $units {
  yosys select -set unit_$unit a:src=*rtl/gw_$unit.sv* a:src=*rtl/gw_${unit}_*.sv* %u \
    c:*u_$unit.* %u w:*u_$unit.* %ci1 a:src=*rtl/ram/* %i %u

  # Skid cells have no name of their own after mapping. We take the skid
  # cells that drive the unit's nets and walk back from them through skid
  # cells and unnamed nets only. An interface net can carry the name of
  # either unit, and where two skids face each other across it, a walk
  # through named nets would carry one unit's skid into the other.
  yosys select -set walk w:*u_$unit.* @global %d %ci1 @skid %i
  set size -1
  while {[count @walk] != $size} {
    set size [count @walk]
    yosys select -set walk @walk %ci1 w:$* %i %ci1 @skid %i @walk %u
  }
  yosys select -set unit_$unit @unit_$unit @walk %u
}

# Readies between units, and ready ports
set readies {}
foreach name [sel w:*.ready w:*.cmd_ready w:*.req_ready w:*.chain_ready %u %u %u] {
  if {![string match u_* $name] && ![string match g_*.u_* $name]} {
    lappend readies $name
  }
}
set in_ports [sel w:m_axi_*ready w:s_axil_*ready %u i:* %i]
set out_ports [sel w:m_axi_*ready w:s_axil_*ready %u o:* %i]
set readies [lsort [concat $readies $in_ports $out_ports]]

# Each build names how many readies it has between its units and at its
# ports. Fewer means the names were not found, and the check would pass on
# nothing.
if {[llength $readies] < $least} {
  puts "ready paths: only [llength $readies] readies found, expected at least $least"
  exit 1
}

proc touched {set} {
  global units
  set found {}
  foreach unit $units {
    if {[count @$set @unit_$unit %i] > 0} {
      lappend found $unit
    }
  }
  return $found
}

set failures 0
puts [format "%-22s %-24s %-24s %s" ready from to verdict]
foreach ready $readies {
  set wire "w:$ready"

  # The unit that drives the ready, from the cells one step back. Its own
  # uses of the net are left out of the output cone.
  yosys select -set net $wire %a
  yosys select -set driver @net %ci1:+\[Y,Q\] @net %d
  set drivers [touched driver]
  yosys select -set readers @net %co1 @net %d
  foreach unit $drivers {
    yosys select -set readers @readers @unit_$unit %d
  }

  # Input cone: combinational logic, then the flops and macros driving it
  yosys select -set backward @net %cie*
  yosys select -set backward_seq @backward %ci1 @seq %i
  yosys select -set backward_all @backward @backward_seq %u
  set from [touched backward_all]
  if {[lsearch -exact $in_ports $ready] >= 0} {
    lappend from fabric
  }

  # Output cone of each reading unit on its own, so that a ready read by
  # two units is not taken for a chain: combinational logic, then the flops
  # and macros it feeds
  set to {}
  set crossings 0
  set macro_hits {}
  set far_ends {}
  if {[lsearch -exact $out_ports $ready] >= 0} {
    set to fabric
    set crossings [llength $from]
  }
  if {[llength $to] > 0} {
    yosys select -set readers @readers @readers %d
  }
  foreach unit [touched readers] {
    yosys select -set start @readers @unit_$unit %i
    yosys select -set forward @start @start %coe* %u
    yosys select -set forward_seq @forward %co1 @start %u @seq %i
    yosys select -set forward_all @forward @forward_seq %u
    set reached [touched forward_all]
    set to [lsort -unique [concat $to $reached]]
    set crossings [expr {max($crossings, [llength $from] + [llength $reached] - 1)}]
    set macro_hits [concat $macro_hits [sel @forward_seq @macros %i]]

    # Registers reached beyond the reading unit, for the report
    foreach other $reached {
      if {$other ne $unit} {
        set far_ends [concat $far_ends [lrange [sel @forward_seq @unit_$other %i %co1 w:* %i] 0 2]]
      }
    }
  }
  set near_ends {}
  foreach unit $from {
    if {$unit ne "fabric" && [lsearch -exact $drivers $unit] < 0} {
      set near_ends [concat $near_ends [lrange [sel @backward_seq @unit_$unit %i %co1 w:* %i] 0 2]]
    }
  }

  # A unit on both sides counts twice: the path leaves it and comes back
  set verdict ok
  if {[llength $from] == 0 && [llength $to] <= 1} {
    set verdict "ok, constant"
  }
  if {$crossings > 1} {
    set verdict "FAIL, $crossings boundaries"
  }
  if {[llength $macro_hits] > 0} {
    set verdict "FAIL, [llength $macro_hits] macros"
    if {$crossings > 1} {
      set verdict "FAIL, $crossings boundaries and [llength $macro_hits] macros"
    }
  }
  if {[string match FAIL* $verdict]} {
    incr failures
  }
  puts [format "%-22s %-24s %-24s %s" $ready [join $from ,] [join $to ,] $verdict]
  if {[string match FAIL* $verdict]} {
    if {[llength $near_ends] > 0} {
      puts "    from registers [join $near_ends {, }]"
    }
    if {[llength $far_ends] > 0} {
      puts "    to registers [join $far_ends {, }]"
    }
    if {[llength $macro_hits] > 0} {
      puts "    to macros [join [lrange $macro_hits 0 2] {, }]"
    }
  }
}

puts "ready paths: [expr {[llength $readies] - $failures}] of [llength $readies] within the rule"
if {$failures > 0} {
  exit 1
}
