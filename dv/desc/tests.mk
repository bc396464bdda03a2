# Register file and batch control: gw_regs alone, and gw_regs with gw_desc
# against the ring model. The three tb_desc tests share one build.
VERILATOR ?= verilator
BUILD     ?= build

DESC_TESTS := desc_regs desc_regs_split desc_batches desc_errors desc_random
TESTS += $(DESC_TESTS)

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
REGS_SIM   := $(DESC_DIR)/tb_regs/sim

desc_batches_RUNS := 1
desc_errors_RUNS  := 2 3
desc_random_RUNS  := 1 2 3

$(DESC_SIM): $(DESC_RTL) $(DESC_TB) $(DESC_VLT)
	mkdir -p $(DESC_DIR)
	$(VERILATOR) $(DESC_FLAGS) --Mdir $(DESC_DIR)/tb_desc -o sim --top-module tb_desc \
	  $(DESC_RTL) $(DESC_TB)

$(REGS_SIM): rtl/gw_pkg.sv rtl/if/gw_ctl_if.sv rtl/gw_regs.sv rtl/chk/gw_regs_chk.sv \
             dv/desc/tb_regs.sv $(DESC_VLT)
	mkdir -p $(DESC_DIR)
	$(VERILATOR) $(DESC_FLAGS) --Mdir $(DESC_DIR)/tb_regs -o sim --top-module tb_regs \
	  rtl/gw_pkg.sv rtl/if/gw_ctl_if.sv rtl/gw_regs.sv rtl/chk/gw_regs_chk.sv dv/desc/tb_regs.sv

.PHONY: $(addprefix test-,$(DESC_TESTS))

# The tests run in parallel, so each shared build is made under a lock
test-desc_regs test-desc_regs_split:
	mkdir -p $(DESC_DIR)
	flock $(DESC_DIR)/.regs.lock $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	  $(REGS_SIM)
	$(REGS_SIM) $(if $(filter test-desc_regs_split,$@),+split)

test-desc_batches test-desc_errors test-desc_random: test-desc_%:
	mkdir -p $(DESC_DIR)
	flock $(DESC_DIR)/.lock $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	  $(DESC_SIM)
	@for seed in $(desc_$*_RUNS); do \
	  $(DESC_SIM) +test=$* +seed=$$seed || exit 1; \
	done
