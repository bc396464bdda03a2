# gw_pad unit tests, fed by gw_rdma. One testbench build serves every
# scenario of a build, and flock keeps parallel runs from building it twice.
# The builds with the Keccak or the RIPEMD-160 path run a SHA-256 scenario too.
VERILATOR ?= verilator
BUILD     ?= build

PAD_TESTS     := blocks stop
PAD_KEC_TESTS := keccak_blocks keccak_stop keccak_sha
PAD_RMD_TESTS := rmd_blocks rmd_stop rmd_sha
PAD_DIR       := $(BUILD)/pad
PAD_SIM       := $(PAD_DIR)/sim/tb_gw_pad
PAD_KEC_SIM   := $(PAD_DIR)/sim_keccak/tb_gw_pad
PAD_RMD_SIM   := $(PAD_DIR)/sim_ripemd/tb_gw_pad
PAD_SEEDS     ?= 1 2 3
pad_keccak_sha_ARG := blocks
pad_rmd_sha_ARG    := blocks

PAD_SRC := rtl/gw_pkg.sv rtl/if/gw_cfg_if.sv rtl/if/gw_rdreq_if.sv rtl/if/gw_rddata_if.sv rtl/if/gw_msg_if.sv \
           rtl/if/gw_job_if.sv rtl/if/gw_blk_if.sv rtl/ram/gw_ram_sp.sv rtl/gw_skid.sv \
           dv/macros/fakeram7_64x256.sv rtl/gw_rdma_req.sv rtl/gw_rdma_align.sv rtl/gw_rdma.sv \
           rtl/gw_pad.sv rtl/chk/gw_rdma_chk.sv rtl/chk/gw_pad_chk.sv dv/rdma/tb_rdma_pkg.sv \
           dv/rdma/tb_axi_rd_slave.sv dv/pad/tb_gw_pad.sv
PAD_VLT := $(wildcard rtl/lint/verilator.vlt)

TESTS += $(addprefix pad_,$(PAD_TESTS) $(PAD_KEC_TESTS) $(PAD_RMD_TESTS))

$(PAD_SIM): PAD_KECCAK := 0
$(PAD_SIM): PAD_RIPEMD := 0
$(PAD_KEC_SIM): PAD_KECCAK := 1
$(PAD_KEC_SIM): PAD_RIPEMD := 0
$(PAD_RMD_SIM): PAD_KECCAK := 0
$(PAD_RMD_SIM): PAD_RIPEMD := 1
$(PAD_SIM) $(PAD_KEC_SIM) $(PAD_RMD_SIM): $(PAD_SRC) $(PAD_VLT) dv/pad/tests.mk
	mkdir -p $(dir $@)
	$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique -O2 \
	  --Mdir $(dir $@) --top-module tb_gw_pad -GKECCAK=$(PAD_KECCAK) -GRIPEMD=$(PAD_RIPEMD) \
	  -o tb_gw_pad $(PAD_VLT) \
	  $(PAD_SRC) > $(dir $@)build.log 2>&1 || (cat $(dir $@)build.log; exit 1)

$(addprefix test-pad_,$(PAD_TESTS)): test-pad_%:
	mkdir -p $(PAD_DIR)
	flock $(PAD_DIR)/.lock $(MAKE) --no-print-directory -f dv/pad/tests.mk $(PAD_SIM)
	for seed in $(PAD_SEEDS); do \
	  $(PAD_SIM) +test=$* +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed || exit 1; \
	done

$(addprefix test-pad_,$(PAD_KEC_TESTS)): test-pad_%:
	mkdir -p $(PAD_DIR)
	flock $(PAD_DIR)/.lock $(MAKE) --no-print-directory -f dv/pad/tests.mk $(PAD_KEC_SIM)
	for seed in $(PAD_SEEDS); do \
	  $(PAD_KEC_SIM) +test=$(or $(pad_$*_ARG),$*) +seed=$$seed +verilator+rand+reset+2 \
	    +verilator+seed+$$seed || exit 1; \
	done

$(addprefix test-pad_,$(PAD_RMD_TESTS)): test-pad_%:
	mkdir -p $(PAD_DIR)
	flock $(PAD_DIR)/.lock $(MAKE) --no-print-directory -f dv/pad/tests.mk $(PAD_RMD_SIM)
	for seed in $(PAD_SEEDS); do \
	  $(PAD_RMD_SIM) +test=$(or $(pad_$*_ARG),$*) +seed=$$seed +verilator+rand+reset+2 \
	    +verilator+seed+$$seed || exit 1; \
	done
