`verilator_config

// A word narrower than the register-file macro leaves the top bits of the
// macro read port unconnected on purpose.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ram/gw_ram_1r1w.sv" -match "*'macro_rdata'*"

// The package holds the constants of every unit, and a check of one unit
// alone uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/gw_pkg.sv"

// The cover points read only the row of a control group's fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/chk/gw_cover.sv" -match "*'gop_ctl'*"
