# Row decomposer against the SHA-256 record model
VERILATOR ?= verilator
BUILD     ?= build
VLT       ?= rtl/lint/verilator.vlt

TESTS += decomp_rows

DECOMP_DIR  := $(BUILD)/decomp/rows
DECOMP_SRCS := rtl/gw_pkg.sv rtl/if/gw_cfg_if.sv rtl/if/gw_row_if.sv rtl/if/gw_cell_if.sv \
               rtl/if/gw_lkp_if.sv rtl/gw_decomp.sv rtl/chk/gw_decomp_chk.sv dv/decomp/tb_decomp.sv
DECOMP_SEEDS := 1 7

.PHONY: test-decomp_rows
test-decomp_rows:
	mkdir -p $(DECOMP_DIR)
	$(VERILATOR) --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique $(VLT) \
	  --Mdir $(DECOMP_DIR) -o sim --top-module tb_decomp -CFLAGS "-std=c++17 -O1" \
	  -LDFLAGS -lcrypto $(DECOMP_SRCS) dv/decomp/tb_decomp.cpp
	@for seed in $(DECOMP_SEEDS); do \
	  $(DECOMP_DIR)/sim +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed || exit 1; \
	done
