# Hash core tests: gw_sched, gw_round and gw_result against the row model
CORE_TESTS := core_rows core_stream core_stop
CORE_RMD_TESTS := core_rmd_rows core_rmd_stream core_rmd_stop core_rmd_sha core_rmd_sha_stream
TESTS += $(CORE_TESTS) $(CORE_RMD_TESTS)

VERILATOR ?= verilator
BUILD ?= build
CORE_BUILD := $(BUILD)/core
CORE_SEED_rows := 1
CORE_SEED_stream := 2
CORE_SEED_stop := 3
CORE_RMD_BUILD := $(BUILD)/core_rmd
CORE_RMD_SEED_rows := 11
CORE_RMD_SEED_stream := 12
CORE_RMD_SEED_stop := 13
CORE_RMD_SEED_sha := 14
CORE_RMD_SEED_sha_stream := 15
CORE_RMD_MODE_sha := rows
CORE_RMD_MODE_sha_stream := stream

CORE_RTL := rtl/gw_pkg.sv rtl/if/gw_cfg_if.sv rtl/if/gw_blk_if.sv rtl/if/gw_sched_if.sv \
            rtl/if/gw_row_if.sv rtl/if/gw_digest_if.sv rtl/if/gw_kdigest_if.sv rtl/if/gw_wsrc_if.sv \
            rtl/ram/gw_ram_1r1w.sv \
            rtl/gw_sched.sv rtl/gw_round.sv rtl/gw_round_rmd.sv rtl/gw_result.sv \
            rtl/chk/gw_sched_chk.sv \
            rtl/chk/gw_round_chk.sv rtl/chk/gw_result_chk.sv dv/macros/fakeregfile_32x46.sv
CORE_TB := dv/core/tb_core.sv dv/core/tb_core.cpp

$(CORE_BUILD)/sim: $(CORE_RTL) $(CORE_TB) dv/core/tests.mk
	mkdir -p $(CORE_BUILD)
	$(VERILATOR) --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  --top-module tb_core --Mdir $(CORE_BUILD)/obj -o ../sim \
	  -CFLAGS "-O2 -std=c++17" -LDFLAGS -lcrypto $(CORE_RTL) $(CORE_TB)

# The three tests share one build and may start in parallel, so the build
# runs under a lock.
$(addprefix test-,$(CORE_TESTS)): test-core_%:
	mkdir -p $(CORE_BUILD)
	flock $(CORE_BUILD)/build.lock $(MAKE) --no-print-directory -f dv/core/tests.mk \
	  BUILD=$(BUILD) VERILATOR=$(VERILATOR) $(CORE_BUILD)/sim
	$(CORE_BUILD)/sim +mode=$* +seed=$(CORE_SEED_$*)

# The build with the RIPEMD-160 path runs its own modes and the SHA-256 rows
$(CORE_RMD_BUILD)/sim: $(CORE_RTL) $(CORE_TB) dv/core/tests.mk
	mkdir -p $(CORE_RMD_BUILD)
	$(VERILATOR) --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  --top-module tb_core -GRIPEMD=1 --Mdir $(CORE_RMD_BUILD)/obj -o ../sim \
	  -CFLAGS "-O2 -std=c++17" -LDFLAGS -lcrypto $(CORE_RTL) $(CORE_TB)

$(addprefix test-,$(CORE_RMD_TESTS)): test-core_rmd_%:
	mkdir -p $(CORE_RMD_BUILD)
	flock $(CORE_RMD_BUILD)/build.lock $(MAKE) --no-print-directory -f dv/core/tests.mk \
	  BUILD=$(BUILD) VERILATOR=$(VERILATOR) $(CORE_RMD_BUILD)/sim
	$(CORE_RMD_BUILD)/sim +mode=$(or $(CORE_RMD_MODE_$*),rmd_$*) +seed=$(CORE_RMD_SEED_$*)

# gw_sched alone, read by index as gw_round reads it in a RIPEMD-160 batch
SCHED_RMD_TESTS := core_rmd_sched core_rmd_sched_stop
TESTS += $(SCHED_RMD_TESTS)
SCHED_RMD_SIM := $(BUILD)/sched_rmd/tb_sched_rmd
SCHED_RMD_SRC := rtl/gw_pkg.sv rtl/if/gw_cfg_if.sv rtl/if/gw_blk_if.sv rtl/if/gw_sched_if.sv \
                 rtl/ram/gw_ram_1r1w.sv dv/macros/fakeregfile_32x46.sv rtl/gw_sched.sv \
                 rtl/chk/gw_sched_chk.sv dv/core/tb_sched_rmd.sv
core_rmd_sched_TEST := reads
core_rmd_sched_stop_TEST := stop

$(SCHED_RMD_SIM): $(SCHED_RMD_SRC) dv/core/tests.mk
	mkdir -p $(dir $@)
	$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique -O2 \
	  --Mdir $(dir $@) --top-module tb_sched_rmd -o tb_sched_rmd $(SCHED_RMD_SRC) \
	  > $(dir $@)build.log 2>&1 || (cat $(dir $@)build.log; exit 1)

$(addprefix test-,$(SCHED_RMD_TESTS)): test-%:
	mkdir -p $(BUILD)/sched_rmd
	flock $(BUILD)/sched_rmd/.lock $(MAKE) --no-print-directory -f dv/core/tests.mk \
	  BUILD=$(BUILD) VERILATOR=$(VERILATOR) $(SCHED_RMD_SIM)
	for seed in 1 2; do \
	  $(SCHED_RMD_SIM) +test=$($*_TEST) +seed=$$seed +verilator+rand+reset+2 \
	    +verilator+seed+$$seed || exit 1; \
	done
