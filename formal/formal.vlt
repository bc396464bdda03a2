`verilator_config

// Lint of the proof harnesses, read after the waiver files in rtl/lint/

// A harness drives only the interface fields its unit reads and watches only
// the outputs its properties need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"
lint_off -rule UNUSEDSIGNAL -file "*formal/gw_*_formal.sv"

// The harness reset is a register with an initial value, which only the
// formal tools give a meaning to.
lint_off -rule PROCASSINIT -file "*formal/gw_*_formal.sv" -match "*'rst_n'*"

// Unused address bits of the burst cutter, as in the unit's own lint run
lint_off -rule UNUSEDSIGNAL -file "*rtl/gw_wdma_cut.sv" -match "*'cmd_addr'*"
