`verilator_config

// Counts are 32 bits and a bank is the 64-bit register-file macro, so the
// upper half of every word is written zero and never read back.
lint_off -rule UNUSEDSIGNAL -file "*rtl/gw_mult_bank.sv" -match "*'ram_rdata'[63:32]*"

// A build without the logUp path has no receiver for the count stream, so
// its fields are driven constant and read by no one.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gw_cnt_if.sv"
