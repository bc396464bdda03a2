`verilator_config

// The descriptor check rejects a continuation of more than 2^26 blocks, so
// gw_pad counts blocks in 27 bits and never reads the top of the job's count.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gw_job_if.sv" -match "*'blocks'[31:27]*"
