# logUp helper builder test: random, conflicting and SHA-256 rows, stop and
# reset in mid-row, padding rows, and the rate of SHA-256 rows
VERILATOR ?= verilator
BUILD     ?= build
VLT       ?= rtl/lint/verilator.vlt

TESTS += log_helper

LOG_HELPER_DIR   := $(BUILD)/loghelp
LOG_HELPER_SRCS  := rtl/gw_pkg.sv rtl/if/gw_hlkp_if.sv rtl/if/gw_inv_if.sv rtl/gw_skid.sv \
                    rtl/gw_logup_helper.sv rtl/chk/gw_logup_helper_chk.sv \
                    dv/loghelp/tb_gw_logup_helper.sv
LOG_HELPER_SEEDS := 1 2

.PHONY: test-log_helper
test-log_helper:
	mkdir -p $(LOG_HELPER_DIR)
	$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique $(VLT) \
	  --Mdir $(LOG_HELPER_DIR) -o sim --top-module tb_gw_logup_helper -j 2 $(LOG_HELPER_SRCS)
	@for seed in $(LOG_HELPER_SEEDS); do \
	  $(LOG_HELPER_DIR)/sim +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed || exit 1; \
	done
