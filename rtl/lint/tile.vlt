`verilator_config

// The trace base is 64-byte aligned and gw_tile keeps command addresses in
// beats, so nothing reads its low five bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gw_cfg_if.sv" -match "*'trace_base'[4:0]*"
