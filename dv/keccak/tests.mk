# gw_keccak against the model's Keccak rows
ifndef GW_KECCAK_MK
GW_KECCAK_MK := 1

include dv/model/tests.mk

VERILATOR ?= verilator
RTL_F     ?= rtl/gw.f
MACRO_F   ?= dv/macros/macros.f
CHK_F     ?= rtl/chk/gw_chk.f
VLT       ?= rtl/lint/verilator.vlt

KECCAK_TESTS := keccak_single keccak_multi keccak_batches keccak_stop_round keccak_stop_absorb \
                keccak_reset keccak_rate
TESTS += $(KECCAK_TESTS)

# Every test has its own fixed seed
KECCAK_SEED_single      := 8101
KECCAK_SEED_multi       := 8102
KECCAK_SEED_batches     := 8103
KECCAK_SEED_stop_round  := 8104
KECCAK_SEED_stop_absorb := 8105
KECCAK_SEED_reset       := 8106
KECCAK_SEED_rate        := 8107
KECCAK_ARGS_rate        := +target=0.98

KECCAK_BUILD := $(VERIF_BUILD)/keccak
KECCAK_RTL   := $(wildcard $(shell cat $(RTL_F) $(MACRO_F) $(CHK_F) 2>/dev/null))
KECCAK_TB    := dv/keccak/tb_keccak.sv dv/keccak/tb_keccak.cpp

# Verilator's own make does not see the model library, so the old binary
# goes first to force the link.
$(KECCAK_BUILD)/Vtb_keccak: $(MODEL_LIB) $(KECCAK_RTL) $(KECCAK_TB) dv/keccak/tests.mk
	rm -f $@
	$(VERILATOR) --cc --exe --build -j $(VERIF_JOBS) --assert --x-assign unique --x-initial unique \
	  -Wno-fatal --top-module tb_keccak --Mdir $(@D) $(wildcard $(VLT)) \
	  -f $(RTL_F) -f $(MACRO_F) -f $(CHK_F) dv/keccak/tb_keccak.sv $(abspath dv/keccak/tb_keccak.cpp) \
	  -CFLAGS "-std=c++17 -O2 -I$(CURDIR)/dv/model" -LDFLAGS "$(abspath $(MODEL_LIB)) -lcrypto"

# Parallel tests share one build, so the build goes through one lock
$(addprefix test-,$(KECCAK_TESTS)): test-keccak_%:
	@mkdir -p $(VERIF_BUILD)
	flock $(VERIF_LOCK) $(VERIF_MAKE) $(KECCAK_BUILD)/Vtb_keccak
	$(KECCAK_BUILD)/Vtb_keccak +mode=$* +seed=$(KECCAK_SEED_$*) $(KECCAK_ARGS_$*)

endif
