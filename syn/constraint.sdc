# One clock for the core and every port, 480 MHz (ASAP7 times in ps)
set clk_period 2083
create_clock -name core_clock -period $clk_period [get_ports clk]

# Ports see 30% of the period outside the block at most and 5% at least
set io_max [expr {$clk_period * 0.30}]
set io_min [expr {$clk_period * 0.05}]
set inputs [delete_from_list [all_inputs] [get_ports clk]]

# Port delays count from the clock edge at a flop beside the AXI ports, not
# at the clock pin. The chip's clock tree brings its AXI flops to the same
# insertion delay as ours, so once our tree is built (331 to 746 ps in the
# first layout of gw_top) an ideal edge at the pin would move every port path
# by that much. Before the clock tree the reference pin sees the ideal edge,
# as the clock pin does.
# The flop that drives m_axi_arvalid takes the port's name in the netlist
set io_ref [get_pins -quiet {u_rdma.m_axi_arvalid*/CLK u_rdma.ar_pending*/CLK}]
if {[llength $io_ref] == 1} {
  set io_clock [list -clock core_clock -reference_pin $io_ref]
} elseif {[llength [get_cells -quiet {u_rdma.*}]] == 0} {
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
} else {
  error "constraint.sdc: no single AR valid flop in u_rdma for the port reference"
}
set_input_delay  -max $io_max {*}$io_clock $inputs
set_input_delay  -min $io_min {*}$io_clock $inputs
set_output_delay -max $io_max {*}$io_clock [all_outputs]
set_output_delay -min $io_min {*}$io_clock [all_outputs]
