`verilator_config

// The low half of m * p is added only for the carry it passes into the bits
// we keep.
lint_off -rule UNUSEDSIGNAL -file "*rtl/gw_fenc_redc.sv" -match "*'mp_low'*"
