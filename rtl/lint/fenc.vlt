`verilator_config

// The low bits of the reciprocal product and of the low half of m * p are
// added only for the carry they pass into the bits we keep.
lint_off -rule UNUSEDSIGNAL -file "*rtl/gw_fenc_lane.sv" -match "*'product'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/gw_fenc_redc.sv" -match "*'mp_low'*"
