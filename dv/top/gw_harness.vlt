`verilator_config

// The one-instance build ties off the second instance, so its inputs are
// left without a load on purpose.
lint_off -rule UNUSEDSIGNAL -file "*dv/top/gw_harness.sv" -match "*'i1_*"
