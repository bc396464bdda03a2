# One clock for the core and every port, 480 MHz (ASAP7 times in ps)
set clk_period 2083
create_clock -name core_clock -period $clk_period [get_ports clk]

# Ports see 30% of the period outside the block at most and 5% at least
set io_max [expr {$clk_period * 0.30}]
set io_min [expr {$clk_period * 0.05}]
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay  -max $io_max -clock core_clock $inputs
set_input_delay  -min $io_min -clock core_clock $inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]
