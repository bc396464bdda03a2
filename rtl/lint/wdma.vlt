`verilator_config

// Write commands start on a whole beat, so the byte offset below the beat is
// zero and dropped (the checker asserts it).
lint_off -rule UNUSEDSIGNAL -file "*rtl/gw_wdma_cut.sv" -match "*'cmd_addr'*"
