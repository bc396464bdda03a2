# One clock for the core and every port, 480 MHz (ASAP7 times in ps, loads in fF)
set clk_period 2083
create_clock -name core_clock -period $clk_period [get_ports clk]

# Clock margins
# Setup takes 80 ps for cycle jitter of the chip's clock and for skew
# between our tree and the chip's tree at the flops we talk to
set clk_setup_margin 80
# Hold takes 30 ps for skew alone, because jitter does not move an edge
# against itself
set clk_hold_margin 30
set_clock_uncertainty -setup $clk_setup_margin [get_clocks core_clock]
set_clock_uncertainty -hold $clk_hold_margin [get_clocks core_clock]

# Ports see 30% of the period outside the block at most and 5% at least
set io_max [expr {$clk_period * 0.30}]
set io_min [expr {$clk_period * 0.05}]
set inputs [delete_from_list [all_inputs] [get_ports clk]]

# Port electrical load
# Every input is driven by a small buffer, the weakest cell the flow itself
# puts on a port, rather than by an ideal edge. At a unit's input the
# buffer's delay comes on top of a budget that already holds the
# neighbouring unit's driver, so the unit keeps about 10 ps in hand there.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
# Every output sees four BUFx2 inputs (0.51 fF each) and about 2 fF of wire
set_load 4.0 [all_outputs]

# Port delays count from the clock edge at a flop beside the AXI ports, not
# at the clock pin. The chip's clock tree brings its AXI flops to the same
# insertion delay as ours, so once our tree is built (331 to 746 ps in the
# first layout of gw_top) an ideal edge at the pin would move every port path
# by that much. Before the clock tree the reference pin sees the ideal edge,
# as the clock pin does.
# The flop that drives m_axi_arvalid takes the port's name in the netlist,
# with a dot in a flat netlist and below the u_rdma instance with units kept
set io_ref [get_pins -quiet {u_rdma.m_axi_arvalid*/CLK u_rdma.ar_pending*/CLK
                             u_rdma/m_axi_arvalid*/CLK u_rdma/ar_pending*/CLK}]
if {[llength $io_ref] == 1} {
  set io_clock [list -clock core_clock -reference_pin $io_ref]
  set_input_delay  -max $io_max {*}$io_clock $inputs
  set_input_delay  -min $io_min {*}$io_clock $inputs
  set_output_delay -max $io_max {*}$io_clock [all_outputs]
  set_output_delay -min $io_min {*}$io_clock [all_outputs]
} elseif {[llength [get_cells -quiet {u_rdma u_rdma.*}]] > 0} {
  error "constraint.sdc: no single AR valid flop in u_rdma for the port reference"
} else {
  # A unit laid out as its own top has no u_rdma instance. Its ports meet
  # the flops of the units around it, which the tree brings to the same
  # insertion delay as its own, so the delays count from the clock pin of
  # its first flop by name. Counted from the clk port, every registered
  # input would need the whole insertion delay of hold buffers.
  set flop_clocks {}
  foreach pin [get_pins -quiet -hierarchical */CLK] {
    lappend flop_clocks [list [get_full_name $pin] $pin]
  }
  if {[llength $flop_clocks] > 0} {
    set io_ref [lindex [lsort -dictionary -index 0 $flop_clocks] 0 1]
    set io_clock [list -clock core_clock -reference_pin $io_ref]
  } else {
    set io_clock [list -clock core_clock]
  }

  # Each port bit takes its own share of the period from the budget file
  # that syn/budget.tcl writes for this unit, so that the shares of the
  # units along any path between them add up to one period
  if {![info exists ::env(GW_PORT_BUDGET)] || ![file readable $::env(GW_PORT_BUDGET)]} {
    error "constraint.sdc: a unit top needs its port budget file in GW_PORT_BUDGET"
  }
  array unset port_budget
  source $::env(GW_PORT_BUDGET)
  set missing {}
  foreach {direction ports} [list input $inputs output [all_outputs]] {
    foreach port $ports {
      set key $direction,[get_full_name $port]
      if {![info exists port_budget($key)]} {
        lappend missing $key
        continue
      }
      lassign $port_budget($key) delay_max delay_min
      set_${direction}_delay -max $delay_max {*}$io_clock $port
      set_${direction}_delay -min $delay_min {*}$io_clock $port
    }
  }
  if {[llength $missing] > 0} {
    error "constraint.sdc: [llength $missing] ports have no budget in $::env(GW_PORT_BUDGET),\
      first [lindex $missing 0]"
  }
}
