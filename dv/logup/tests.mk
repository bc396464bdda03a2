# logUp arithmetic: the Montgomery multiplier against 128-bit integers, and
# the inverse table's build against extension inverses by Fermat's theorem
VERILATOR ?= verilator
BUILD     ?= build
VLT       ?= rtl/lint/verilator.vlt

LOGUP_TESTS := log_mul log_table
TESTS += $(LOGUP_TESTS)

LOGUP_CFLAGS := -std=c++17 -O2 -I$(CURDIR)/dv/logup

LOG_MUL_SRCS := rtl/gw_pkg.sv rtl/gw_logup_mul.sv rtl/chk/gw_logup_mul_chk.sv dv/logup/tb_logup_mul.sv
LOG_MUL_SEEDS := 1 2

LOG_TABLE_SRCS := rtl/gw_pkg.sv rtl/if/gw_inv_if.sv rtl/ram/gw_ram_1r1w.sv \
                  dv/macros/fakeregfile_128x64.sv rtl/gw_logup_mul.sv rtl/gw_logup_ext.sv \
                  rtl/gw_logup_pow.sv rtl/gw_logup_table.sv rtl/chk/gw_logup_mul_chk.sv \
                  rtl/chk/gw_logup_table_chk.sv \
                  dv/logup/tb_logup_table.sv
LOG_TABLE_SEEDS := 1

.PHONY: $(addprefix test-,$(LOGUP_TESTS))
test-log_mul:
	mkdir -p $(BUILD)/logup/mul
	$(VERILATOR) --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique $(VLT) \
	  --Mdir $(BUILD)/logup/mul -o sim --top-module tb_logup_mul -CFLAGS "$(LOGUP_CFLAGS)" \
	  $(LOG_MUL_SRCS) dv/logup/tb_logup_mul.cpp
	@for seed in $(LOG_MUL_SEEDS); do \
	  $(BUILD)/logup/mul/sim +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed || exit 1; \
	done

test-log_table:
	mkdir -p $(BUILD)/logup/table
	$(VERILATOR) --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique $(VLT) \
	  --Mdir $(BUILD)/logup/table -o sim --top-module tb_logup_table -CFLAGS "$(LOGUP_CFLAGS)" \
	  $(LOG_TABLE_SRCS) dv/logup/tb_logup_table.cpp
	@for seed in $(LOG_TABLE_SEEDS); do \
	  $(BUILD)/logup/table/sim +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed || exit 1; \
	done
