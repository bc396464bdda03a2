# gw_fenc unit tests: every trace cell in every field and encoding, and the
# count multiply-reduce against 64-bit arithmetic, in Montgomery batches and
# in logUp passes of both encodings
FENC_TESTS := fenc_cells fenc_redc fenc_logup
TESTS += $(FENC_TESTS)

VERILATOR ?= verilator
BUILD     ?= build

FENC_SIM_FLAGS = $(or $(SIM_FLAGS),--binary --timing --assert --x-assign unique \
  --x-initial unique rtl/lint/verilator.vlt)
FENC_RUN_FLAGS = $(or $(SIM_RUN_FLAGS),+verilator+rand+reset+2 +verilator+seed+1)
FENC_FILES := rtl/gw_pkg.sv rtl/if/gw_cfg_if.sv rtl/if/gw_cell_if.sv rtl/if/gw_wsrc_if.sv \
  rtl/if/gw_redc_if.sv rtl/gw_fenc_lane.sv rtl/gw_fenc_redc.sv rtl/gw_fenc.sv \
  rtl/chk/gw_fenc_chk.sv dv/fenc/tb_gw_fenc.sv

.PHONY: $(addprefix test-,$(FENC_TESTS))
$(addprefix test-,$(FENC_TESTS)): test-fenc_%:
	mkdir -p $(BUILD)/fenc/$*
	$(VERILATOR) $(FENC_SIM_FLAGS) --Mdir $(BUILD)/fenc/$* -o sim --top-module tb_gw_fenc \
	  $(FENC_FILES)
	$(BUILD)/fenc/$*/sim $(FENC_RUN_FLAGS) +test=$*
