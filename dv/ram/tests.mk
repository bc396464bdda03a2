# RAM wrappers, one flop shape and one macro shape each, and a small array
# kept in a macro
RAM_TESTS := ram_sp_flop ram_sp_macro ram_1r1w_flop ram_1r1w_macro ram_1r1w_small_macro
TESTS += $(RAM_TESTS)

ram_sp_flop_ARGS    := --top-module tb_gw_ram_sp -GDEPTH=16 -GWIDTH=32
ram_sp_macro_ARGS   := --top-module tb_gw_ram_sp -GDEPTH=64 -GWIDTH=256
ram_1r1w_flop_ARGS  := --top-module tb_gw_ram_1r1w -GDEPTH=32 -GWIDTH=46
ram_1r1w_macro_ARGS := --top-module tb_gw_ram_1r1w -GDEPTH=128 -GWIDTH=40
ram_1r1w_small_macro_ARGS := --top-module tb_gw_ram_1r1w -GDEPTH=32 -GWIDTH=6 -GFORCE_MACRO=1

$(addprefix test-,$(RAM_TESTS)): test-%:
	mkdir -p $(BUILD)/ram/$*
	$(VERILATOR) $(SIM_FLAGS) --Mdir $(BUILD)/ram/$* -o sim $($*_ARGS) \
	  -f $(RTL_F) -f $(MACRO_F) -f $(CHK_F) dv/ram/tb_gw_ram_sp.sv dv/ram/tb_gw_ram_1r1w.sv
	$(BUILD)/ram/$*/sim $(SIM_RUN_FLAGS)
