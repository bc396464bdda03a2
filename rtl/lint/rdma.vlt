`verilator_config

// Descriptor reads are whole aligned beats, so the front end's offset,
// last-beat size and tail outputs are left open on that instance.
lint_off -rule PINCONNECTEMPTY -file "*rtl/gw_rdma.sv" -match "*'info_*"

// The descriptor FIFO state is read by the bound checker only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/gw_rdma.sv" -match "*'desc_info_valid'*"
