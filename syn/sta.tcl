# Setup check of the synthesized netlist before placement, slow corner

foreach name {GW_LIBS GW_NETLIST GW_SDC GW_REPORT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "sta: $name is not set"
    exit 1
  }
}

# Platform libraries put timing groups on some output pins
suppress_msg 1212

foreach lib $::env(GW_LIBS) {
  read_liberty $lib
}
read_verilog $::env(GW_NETLIST)
link_design gw_top
read_sdc $::env(GW_SDC)

# Every register and port must be timed, or the slack below means nothing
check_setup -verbose -unconstrained_endpoints -no_clock -loops > $::env(GW_REPORT).setup
set setup_file [open $::env(GW_REPORT).setup r]
set setup_text [string trim [read $setup_file]]
close $setup_file
if {$setup_text ne ""} {
  puts $setup_text
  puts "sta: constraints do not cover the design"
  exit 1
}

# The reset net is not buffered until placement, so we leave the reset port
# out here and time data paths only. The coverage check above runs first
# because some endpoints (m_axi_rready) are reached from the reset alone.
set_false_path -from [get_ports rst_n]

# Ten worst endpoints in full, then as a summary
report_checks -path_delay max -group_path_count 10 -fields {fanout capacitance slew} \
  -digits 1 > $::env(GW_REPORT)
report_checks -path_delay max -group_path_count 10 -format summary -digits 1

# Port budgets tend to fill the list above, so internal paths get their own
set registers_from [all_registers -clock_pins]
set registers_to [all_registers -data_pins]
report_checks -path_delay max -from $registers_from -to $registers_to -group_path_count 10 \
  -fields {fanout capacitance slew} -digits 1 >> $::env(GW_REPORT)
puts "Register to register"
report_checks -path_delay max -from $registers_from -to $registers_to -group_path_count 10 \
  -format summary -digits 1

set slack [sta::worst_slack -max]
if {![string is double -strict $slack] || $slack > 1e6} {
  puts "sta: no constrained path found"
  exit 1
}
puts [format "worst setup slack %.1f ps" $slack]
if {$slack < 0} {
  puts "sta: negative setup slack"
  exit 1
}
exit 0
