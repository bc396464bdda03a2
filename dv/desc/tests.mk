# Register file and batch control: gw_regs alone, gw_regs with gw_desc against
# the ring model in builds without and with the Keccak, the RIPEMD-160 or the
# logUp path, and the Keccak row arithmetic of the check pass alone. The tb_desc
# tests of one build share it.
VERILATOR ?= verilator
BUILD     ?= build

DESC_TESTS := desc_regs desc_regs_split desc_batches desc_errors desc_random desc_keccak \
              desc_keccak_off desc_keccak_random desc_rows
DESC_RMD_TESTS := desc_rmd desc_rmd_off desc_rmd_random desc_rmd_batches
DESC_LOGUP_TESTS := desc_logup desc_logup_off desc_logup_random desc_logup_batches
TESTS += $(DESC_TESTS) $(DESC_RMD_TESTS) $(DESC_LOGUP_TESTS)

DESC_DIR   := $(BUILD)/desc
DESC_VLT   := rtl/lint/verilator.vlt rtl/lint/desc.vlt
DESC_FLAGS := --binary --timing --assert --x-assign unique --x-initial unique -j 2 $(DESC_VLT)
DESC_IF    := rtl/if/gw_ctl_if.sv rtl/if/gw_cfg_if.sv rtl/if/gw_rdreq_if.sv \
              rtl/if/gw_rddata_if.sv rtl/if/gw_job_if.sv rtl/if/gw_wsrc_if.sv
DESC_RTL   := rtl/gw_pkg.sv $(DESC_IF) rtl/gw_regs.sv rtl/gw_desc_fetch.sv \
              rtl/gw_desc_check.sv rtl/gw_desc_run.sv rtl/gw_desc.sv \
              rtl/chk/gw_regs_chk.sv rtl/chk/gw_desc_chk.sv
DESC_TB    := dv/desc/desc_tb_pkg.sv dv/desc/tb_desc.sv
DESC_SIM   := $(DESC_DIR)/tb_desc/sim
DESC_K_SIM := $(DESC_DIR)/tb_desc_keccak/sim
DESC_R_SIM := $(DESC_DIR)/tb_desc_ripemd/sim
DESC_L_SIM := $(DESC_DIR)/tb_desc_logup/sim
ROWS_SIM   := $(DESC_DIR)/tb_desc_rows/sim
REGS_SIM   := $(DESC_DIR)/tb_regs/sim

# Every run starts from random initial state, seeded with the run's own seed
DESC_RUN = +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed

desc_regs_RUNS          := 1
desc_regs_split_RUNS    := 2
desc_rows_RUNS          := 7
desc_batches_RUNS       := 1
desc_errors_RUNS        := 2 3
desc_random_RUNS        := 1 2 3
desc_keccak_RUNS        := 4
desc_keccak_off_RUNS    := 4
desc_keccak_random_RUNS := 5 6
desc_rmd_RUNS           := 7
desc_rmd_off_RUNS       := 7
desc_rmd_random_RUNS    := 8 9
desc_rmd_batches_RUNS   := 1
desc_rmd_TEST           := ripemd
desc_rmd_off_TEST       := ripemd
desc_rmd_random_TEST    := ripemd_random
desc_rmd_batches_TEST   := batches
desc_logup_RUNS         := 10
desc_logup_off_RUNS     := 10
desc_logup_random_RUNS  := 11 12
desc_logup_batches_RUNS := 1
desc_logup_TEST         := logup
desc_logup_off_TEST     := logup
desc_logup_random_TEST  := logup_random
desc_logup_batches_TEST := batches

$(DESC_SIM): $(DESC_RTL) $(DESC_TB) $(DESC_VLT)
	mkdir -p $(DESC_DIR)
	$(VERILATOR) $(DESC_FLAGS) --Mdir $(DESC_DIR)/tb_desc -o sim --top-module tb_desc \
	  $(DESC_RTL) $(DESC_TB)

$(DESC_K_SIM): $(DESC_RTL) $(DESC_TB) $(DESC_VLT)
	mkdir -p $(DESC_DIR)
	$(VERILATOR) $(DESC_FLAGS) --Mdir $(DESC_DIR)/tb_desc_keccak -o sim --top-module tb_desc \
	  -GKECCAK=1 $(DESC_RTL) $(DESC_TB)

$(ROWS_SIM): rtl/gw_pkg.sv rtl/gw_desc_check.sv dv/desc/desc_tb_pkg.sv dv/desc/tb_desc_rows.sv \
             $(DESC_VLT)
	mkdir -p $(DESC_DIR)
	$(VERILATOR) $(DESC_FLAGS) --Mdir $(DESC_DIR)/tb_desc_rows -o sim --top-module tb_desc_rows \
	  rtl/gw_pkg.sv rtl/gw_desc_check.sv dv/desc/desc_tb_pkg.sv dv/desc/tb_desc_rows.sv

$(REGS_SIM): rtl/gw_pkg.sv rtl/if/gw_ctl_if.sv rtl/gw_regs.sv rtl/chk/gw_regs_chk.sv \
             dv/desc/tb_regs.sv $(DESC_VLT)
	mkdir -p $(DESC_DIR)
	$(VERILATOR) $(DESC_FLAGS) --Mdir $(DESC_DIR)/tb_regs -o sim --top-module tb_regs \
	  rtl/gw_pkg.sv rtl/if/gw_ctl_if.sv rtl/gw_regs.sv rtl/chk/gw_regs_chk.sv dv/desc/tb_regs.sv

.PHONY: $(addprefix test-,$(DESC_TESTS) $(DESC_RMD_TESTS) $(DESC_LOGUP_TESTS))

# The tests run in parallel, so each shared build is made under a lock
test-desc_regs test-desc_regs_split: test-%:
	mkdir -p $(DESC_DIR)
	flock $(DESC_DIR)/.regs.lock $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	  $(REGS_SIM)
	@for seed in $($*_RUNS); do \
	  $(REGS_SIM) $(DESC_RUN) $(if $(filter desc_regs_split,$*),+split) || exit 1; \
	done

test-desc_batches test-desc_errors test-desc_random: test-desc_%:
	mkdir -p $(DESC_DIR)
	flock $(DESC_DIR)/.lock $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	  $(DESC_SIM)
	@for seed in $(desc_$*_RUNS); do \
	  $(DESC_SIM) +test=$* $(DESC_RUN) || exit 1; \
	done

# Keccak batches without the path are malformed with reason 11
test-desc_keccak_off:
	mkdir -p $(DESC_DIR)
	flock $(DESC_DIR)/.lock $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	  $(DESC_SIM)
	@for seed in $(desc_keccak_off_RUNS); do \
	  $(DESC_SIM) +test=keccak $(DESC_RUN) || exit 1; \
	done

test-desc_keccak test-desc_keccak_random: test-desc_%:
	mkdir -p $(DESC_DIR)
	flock $(DESC_DIR)/.keccak.lock $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	  $(DESC_K_SIM)
	@for seed in $(desc_$*_RUNS); do \
	  $(DESC_K_SIM) +test=$* $(DESC_RUN) || exit 1; \
	done

test-desc_rows:
	mkdir -p $(DESC_DIR)
	flock $(DESC_DIR)/.rows.lock $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	  $(ROWS_SIM)
	@for seed in $(desc_rows_RUNS); do \
	  $(ROWS_SIM) $(DESC_RUN) || exit 1; \
	done

$(DESC_R_SIM): $(DESC_RTL) $(DESC_TB) $(DESC_VLT)
	mkdir -p $(DESC_DIR)
	$(VERILATOR) $(DESC_FLAGS) --Mdir $(DESC_DIR)/tb_desc_ripemd -o sim --top-module tb_desc \
	  -GRIPEMD=1 $(DESC_RTL) $(DESC_TB)

# RIPEMD-160 batches without the path are malformed with reason 11
test-desc_rmd_off:
	mkdir -p $(DESC_DIR)
	flock $(DESC_DIR)/.lock $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	  $(DESC_SIM)
	@for seed in $(desc_rmd_off_RUNS); do \
	  $(DESC_SIM) +test=$(desc_rmd_off_TEST) $(DESC_RUN) || exit 1; \
	done

test-desc_rmd test-desc_rmd_random test-desc_rmd_batches: test-%:
	mkdir -p $(DESC_DIR)
	flock $(DESC_DIR)/.ripemd.lock $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	  $(DESC_R_SIM)
	@for seed in $($*_RUNS); do \
	  $(DESC_R_SIM) +test=$($*_TEST) $(DESC_RUN) || exit 1; \
	done

$(DESC_L_SIM): $(DESC_RTL) $(DESC_TB) $(DESC_VLT)
	mkdir -p $(DESC_DIR)
	$(VERILATOR) $(DESC_FLAGS) --Mdir $(DESC_DIR)/tb_desc_logup -o sim --top-module tb_desc \
	  -GLOGUP=1 $(DESC_RTL) $(DESC_TB)

# logUp batches without the path are malformed with reason 13, and a
# challenge outside a logUp batch with reason 16 in every build
test-desc_logup_off:
	mkdir -p $(DESC_DIR)
	flock $(DESC_DIR)/.lock $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	  $(DESC_SIM)
	@for seed in $(desc_logup_off_RUNS); do \
	  $(DESC_SIM) +test=$(desc_logup_off_TEST) $(DESC_RUN) || exit 1; \
	done

test-desc_logup test-desc_logup_random test-desc_logup_batches: test-%:
	mkdir -p $(DESC_DIR)
	flock $(DESC_DIR)/.logup.lock $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	  $(DESC_L_SIM)
	@for seed in $($*_RUNS); do \
	  $(DESC_L_SIM) +test=$($*_TEST) $(DESC_RUN) || exit 1; \
	done
