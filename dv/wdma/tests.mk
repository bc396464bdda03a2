# gw_wdma unit tests: random bursts from every source with a reset in
# mid-traffic, error responses, batch stop with the outstanding limit reached,
# batch stop cutting a command that had an error, and W occupancy
WDMA_TESTS := wdma_bursts wdma_errors wdma_stop wdma_stop_error wdma_rate
TESTS += $(WDMA_TESTS)

VERILATOR ?= verilator
BUILD     ?= build

WDMA_SIM_FLAGS = $(or $(SIM_FLAGS),--binary --timing --assert --x-assign unique \
  --x-initial unique rtl/lint/verilator.vlt)
WDMA_RUN_FLAGS = $(or $(SIM_RUN_FLAGS),+verilator+rand+reset+2 +verilator+seed+1)
WDMA_FILES := rtl/gw_pkg.sv rtl/if/gw_cfg_if.sv rtl/if/gw_wsrc_if.sv rtl/ram/gw_ram_1r1w.sv \
  dv/macros/fakeregfile_32x46.sv rtl/gw_skid.sv rtl/gw_wdma_cut.sv rtl/gw_wdma.sv rtl/chk/gw_wdma_chk.sv \
  dv/wdma/tb_gw_wdma.sv

.PHONY: $(addprefix test-,$(WDMA_TESTS))
$(addprefix test-,$(WDMA_TESTS)): test-wdma_%:
	mkdir -p $(BUILD)/wdma/$*
	$(VERILATOR) $(WDMA_SIM_FLAGS) --Mdir $(BUILD)/wdma/$* -o sim --top-module tb_gw_wdma \
	  $(WDMA_FILES)
	$(BUILD)/wdma/$*/sim $(WDMA_RUN_FLAGS) +test=$*
