# gw_tile unit test: both layouts, the memory image checked against the layout
# model
TILE_TESTS := tile_transpose
TESTS += $(TILE_TESTS)

VERILATOR ?= verilator
BUILD     ?= build

TILE_SIM_FLAGS = $(or $(SIM_FLAGS),--binary --timing --assert --x-assign unique \
  --x-initial unique rtl/lint/verilator.vlt)
TILE_RUN_FLAGS = $(or $(SIM_RUN_FLAGS),+verilator+rand+reset+2 +verilator+seed+1)
TILE_FILES := rtl/gw_pkg.sv rtl/if/gw_cfg_if.sv rtl/if/gw_cell_if.sv rtl/if/gw_wsrc_if.sv \
  rtl/ram/gw_ram_sp.sv dv/macros/fakeram7_128x64.sv rtl/gw_tile_bank.sv \
  rtl/gw_tile_col.sv rtl/gw_tile.sv rtl/chk/gw_tile_chk.sv dv/tile/tb_tile.sv
TILE_SEEDS := 1 2 3

.PHONY: $(addprefix test-,$(TILE_TESTS))
test-tile_transpose:
	mkdir -p $(BUILD)/tile/transpose
	$(VERILATOR) $(TILE_SIM_FLAGS) -j 4 --Mdir $(BUILD)/tile/transpose -o sim --top-module tb_tile \
	  $(TILE_FILES)
	@for seed in $(TILE_SEEDS); do \
	  $(BUILD)/tile/transpose/sim $(TILE_RUN_FLAGS) +seed=$$seed || exit 1; \
	done
