# Row decomposer against the SHA-256 record model, and in the builds with the
# Keccak or RIPEMD-160 path against the operations table or the RIPEMD-160
# row layout as well. The builds with the logUp path add logUp passes.
VERILATOR ?= verilator
BUILD     ?= build
VLT       ?= rtl/lint/verilator.vlt

TESTS += decomp_rows decomp_keccak decomp_rmd_rows decomp_logup decomp_logup_keccak decomp_logup_rmd

DECOMP_SRCS := rtl/gw_pkg.sv rtl/if/gw_cfg_if.sv rtl/if/gw_row_if.sv rtl/if/gw_gop_if.sv \
               rtl/if/gw_cell_if.sv rtl/if/gw_lkp_if.sv rtl/if/gw_hlkp_if.sv rtl/gw_skid.sv \
               rtl/gw_decomp.sv rtl/chk/gw_decomp_chk.sv dv/decomp/tb_decomp.sv
DECOMP_SEEDS := 1 7

decomp_rows_KECCAK   := 0
decomp_keccak_KECCAK := 1
decomp_rmd_rows_KECCAK := 0
decomp_rmd_rows_RIPEMD := 1
decomp_logup_KECCAK := 0
decomp_logup_LOGUP  := 1
decomp_logup_keccak_KECCAK := 1
decomp_logup_keccak_LOGUP  := 1
decomp_logup_rmd_KECCAK := 0
decomp_logup_rmd_RIPEMD := 1
decomp_logup_rmd_LOGUP  := 1

.PHONY: test-decomp_rows test-decomp_keccak test-decomp_rmd_rows test-decomp_logup \
        test-decomp_logup_keccak test-decomp_logup_rmd
test-decomp_rows test-decomp_keccak test-decomp_rmd_rows test-decomp_logup test-decomp_logup_keccak \
test-decomp_logup_rmd: test-%:
	mkdir -p $(BUILD)/decomp/$*
	$(VERILATOR) --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique $(VLT) \
	  --Mdir $(BUILD)/decomp/$* -o sim --top-module tb_decomp -GKECCAK=$($*_KECCAK) \
	  -GRIPEMD=$(or $($*_RIPEMD),0) -GLOGUP=$(or $($*_LOGUP),0) \
	  -CFLAGS "-std=c++17 -O1" -LDFLAGS -lcrypto $(DECOMP_SRCS) dv/decomp/tb_decomp.cpp
	@for seed in $(DECOMP_SEEDS); do \
	  $(BUILD)/decomp/$*/sim +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed || exit 1; \
	done
