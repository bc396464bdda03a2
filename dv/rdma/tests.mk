# gw_rdma unit tests. One testbench build serves every scenario, and flock
# keeps parallel runs from building it twice.
VERILATOR ?= verilator
BUILD     ?= build

RDMA_TESTS := sweep errors outstanding shared stop rate reset stall
RDMA_DIR   := $(BUILD)/rdma
RDMA_SIM   := $(RDMA_DIR)/sim/tb_gw_rdma
RDMA_SEEDS ?= 1 2 3

RDMA_SRC := rtl/gw_pkg.sv rtl/if/gw_cfg_if.sv rtl/if/gw_rdreq_if.sv rtl/if/gw_rddata_if.sv rtl/if/gw_msg_if.sv \
            rtl/ram/gw_ram_sp.sv \
            dv/macros/fakeram7_64x256.sv rtl/gw_rdma_req.sv rtl/gw_rdma_align.sv rtl/gw_rdma.sv \
            rtl/chk/gw_rdma_chk.sv dv/rdma/tb_rdma_pkg.sv dv/rdma/tb_axi_rd_slave.sv \
            dv/rdma/tb_gw_rdma.sv
RDMA_VLT := $(wildcard rtl/lint/verilator.vlt)

TESTS += $(addprefix rdma_,$(RDMA_TESTS))

$(RDMA_SIM): $(RDMA_SRC) $(RDMA_VLT) dv/rdma/tests.mk
	mkdir -p $(RDMA_DIR)
	$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique -O2 \
	  --Mdir $(RDMA_DIR)/sim --top-module tb_gw_rdma -o tb_gw_rdma $(RDMA_VLT) $(RDMA_SRC) \
	  > $(RDMA_DIR)/build.log 2>&1 || (cat $(RDMA_DIR)/build.log; exit 1)

$(addprefix test-rdma_,$(RDMA_TESTS)): test-rdma_%:
	mkdir -p $(RDMA_DIR)
	flock $(RDMA_DIR)/.lock $(MAKE) --no-print-directory -f dv/rdma/tests.mk $(RDMA_SIM)
	for seed in $(RDMA_SEEDS); do \
	  $(RDMA_SIM) +test=$* +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed || exit 1; \
	done
