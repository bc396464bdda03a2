# Table side of a logUp pass on a real inverse table, against t_i and S_i
# computed from their definitions
LOG_SIDE_SRCS := rtl/gw_pkg.sv rtl/if/gw_inv_if.sv rtl/if/gw_cnt_if.sv rtl/if/gw_wsrc_if.sv \
                 rtl/ram/gw_ram_1r1w.sv dv/macros/fakeregfile_128x64.sv \
                 dv/macros/fakeregfile_64x64.sv rtl/gw_logup_mul.sv rtl/gw_logup_ext.sv \
                 rtl/gw_logup_pow.sv rtl/gw_logup_table.sv rtl/gw_logup_side.sv \
                 rtl/chk/gw_logup_mul_chk.sv rtl/chk/gw_logup_table_chk.sv \
                 rtl/chk/gw_logup_side_chk.sv dv/logside/tb_logup_side.sv
LOG_SIDE_SEEDS := 1 2

TESTS += log_side

.PHONY: test-log_side
test-log_side:
	mkdir -p $(BUILD)/logup/side
	$(VERILATOR) --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique $(VLT) \
	  --Mdir $(BUILD)/logup/side -o sim --top-module tb_logup_side \
	  -CFLAGS "-std=c++17 -O2 -I$(CURDIR)/dv/logup" \
	  $(LOG_SIDE_SRCS) dv/logside/tb_logup_side.cpp
	@for seed in $(LOG_SIDE_SEEDS); do \
	  $(BUILD)/logup/side/sim +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed || exit 1; \
	done
