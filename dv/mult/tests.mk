# Multiplicity counter tests: mult_counts on the default build, mult_lanes
# with the lane buffers of the Keccak build
VERILATOR ?= verilator
BUILD     ?= build
VLT       ?= rtl/lint/verilator.vlt

TESTS += mult_counts mult_lanes

MULT_DIR  := $(BUILD)/mult/counts
MULT_SRCS := rtl/lint/mult.vlt rtl/gw_pkg.sv rtl/if/gw_cfg_if.sv rtl/if/gw_lkp_if.sv \
             rtl/if/gw_redc_if.sv rtl/if/gw_wsrc_if.sv rtl/if/gw_cnt_if.sv rtl/ram/gw_ram_1r1w.sv \
             dv/macros/fakeregfile_128x64.sv rtl/gw_mult_bank.sv rtl/gw_mult.sv \
             rtl/chk/gw_mult_bank_chk.sv rtl/chk/gw_mult_chk.sv dv/mult/tb_gw_mult.sv
MULT_SEEDS := 1 2

MULT_LANES_DIR   := $(BUILD)/mult/lanes
MULT_LANES_DEPTH := 4
MULT_LANES_SEEDS := 3 4

.PHONY: test-mult_counts test-mult_lanes
test-mult_counts:
	mkdir -p $(MULT_DIR)
	$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique $(VLT) \
	  --Mdir $(MULT_DIR) -o sim --top-module tb_gw_mult -j 2 $(MULT_SRCS)
	@for seed in $(MULT_SEEDS); do \
	  $(MULT_DIR)/sim +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed || exit 1; \
	done

test-mult_lanes:
	mkdir -p $(MULT_LANES_DIR)
	$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique $(VLT) \
	  --Mdir $(MULT_LANES_DIR) -o sim --top-module tb_gw_mult -GLANE_DEPTH=$(MULT_LANES_DEPTH) -j 2 \
	  $(MULT_SRCS)
	@for seed in $(MULT_LANES_SEEDS); do \
	  $(MULT_LANES_DIR)/sim +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed || exit 1; \
	done
