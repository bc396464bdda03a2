# Glasswort-SWE lint, elaboration and tests

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
JOBS      ?= $(shell nproc)
BUILD     := build

RTL_F   := rtl/gw.f
MACRO_F := dv/macros/macros.f
CHK_F   := rtl/chk/gw_chk.f
VLT     := $(wildcard rtl/lint/*.vlt)
MACROS  := $(basename $(notdir $(shell cat $(MACRO_F))))

# Tops to check, each written as top:-Gname=value:...
LINT_TOPS ?= gw_top gw_top:-GINSTANCE_ID=7 gw_ram_sp:-GDEPTH=16:-GWIDTH=32 gw_ram_sp:-GDEPTH=64:-GWIDTH=256 \
             gw_ram_1r1w:-GDEPTH=32:-GWIDTH=46 gw_ram_1r1w:-GDEPTH=128:-GWIDTH=40
RTL_FILES := $(shell cat $(RTL_F))
ELAB_TOPS ?= $(if $(filter rtl/gw_top.sv,$(RTL_FILES)),gw_top,$(LINT_TOPS))

SLANG_FLAGS   := -q -Wextra -Werror
SIM_FLAGS     := --binary --timing --assert --x-assign unique --x-initial unique $(VLT)
SIM_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+1

TESTS :=
include $(wildcard dv/*/tests.mk)

.PHONY: lint elab test coverage synth sta clean

lint:
	@for entry in $(LINT_TOPS); do \
	  set -- $$(echo $$entry | tr : ' '); top=$$1; shift; \
	  echo "lint $$top $$*"; \
	  $(VERILATOR) --lint-only --quiet -Wall $(VLT) -f $(RTL_F) -f $(MACRO_F) -f $(CHK_F) \
	    --top-module $$top "$$@" || exit 1; \
	  $(SLANG) $(SLANG_FLAGS) -f $(RTL_F) -f $(MACRO_F) -f $(CHK_F) --top $$top "$$@" || exit 1; \
	done
	@echo "lint every top"
	@$(SLANG) $(SLANG_FLAGS) -f $(RTL_F) -f $(MACRO_F) -f $(CHK_F)

# read_slang ties an unassigned variable to X, which check cannot see. X
# inputs of multiplexers are don't-cares, so we drop those and then fail on
# any X constant that is left.
elab:
	@mkdir -p $(BUILD)/elab
	@for entry in $(ELAB_TOPS); do \
	  set -- $$(echo $$entry | tr : ' '); top=$$1; shift; \
	  echo "elab $$top $$*"; \
	  $(YOSYS) -q -l $(BUILD)/elab/$$(echo $$entry | tr ':=' '_-').log -p " \
	    read_slang -D SYNTHESIS --ignore-assertions $(addprefix --blackboxed-module ,$(MACROS)) \
	      -f $(RTL_F) -f $(MACRO_F) --top $$top $$*; \
	    hierarchy -check -top $$top; \
	    proc; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; \
	    flatten; \
	    check -assert; \
	    opt_expr -mux_undef; \
	    setundef -anyseq; \
	    opt_clean; \
	    select -assert-none t:\$$anyseq %co:+[Y] t:\$$anyseq %d; \
	    stat" || exit 1; \
	done

test:
	@JOBS=$(JOBS) bash dv/scripts/run_tests.sh $(TESTS)

# Line, branch and cover-point coverage over the top-level tests with their
# own seeds. The occupancy tests add millions of cycles and no new logic, so
# they are left out.
VERILATOR_COVERAGE ?= verilator_coverage
COV_DIR   := $(BUILD)/coverage
COV_TESTS := $(filter-out occupancy_%,$(TOP_TESTS))
COV_DATA  := $(COV_TESTS:%=$(COV_DIR)/data/%.dat)
COV_BUILD := $(MAKE) --no-print-directory -j$(JOBS) BUILD=$(COV_DIR) VERIF_JOBS=$(JOBS) \
             VERILATOR="$(VERILATOR) --coverage-line --coverage-user" \
             TOP_EXTRA="dv/coverage/gw_cov_dump.sv dv/coverage/cov_dump.cpp"

coverage:
	@rm -rf $(COV_DIR)/data
	@mkdir -p $(COV_DIR)/data
	@$(COV_BUILD) $(COV_DIR)/verif/top1/Vgw_harness $(COV_DIR)/verif/top2/Vgw_harness \
	  > $(COV_DIR)/build.log 2>&1 || { tail -n 30 $(COV_DIR)/build.log; exit 1; }
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(COV_DATA)
	@$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(COV_DATA)
	@$(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotated $(COV_DIR)/merged.dat > /dev/null
	@$(PYTHON) dv/coverage/report.py --data $(COV_DIR)/merged.dat --files $(RTL_F) \
	  --exclusions dv/coverage/exclusions.txt --uncovered $(COV_DIR)/uncovered.txt

$(COV_DIR)/data/%.dat:
	@GW_COVERAGE_FILE=$@.part $(COV_DIR)/verif/top$(or $(top_$*_BUILD),1)/Vgw_harness $(top_$*_ARGS) \
	  > $(COV_DIR)/data/$*.log 2>&1 && grep -q '^PASS' $(COV_DIR)/data/$*.log && mv $@.part $@ \
	  || { echo "coverage run $* failed, see $(COV_DIR)/data/$*.log"; exit 1; }
	@echo "ran $*"

# SymbiYosys proofs, one run per file in formal/. sby exits non-zero for a
# proof that fails, errors, times out or stays undecided, and so does the
# target. Its summary line differs from the test target's closing line, which
# stays the one CI reads.
SBY         ?= sby
FORMAL_RUNS := $(basename $(notdir $(wildcard formal/*.sby)))

.PHONY: formal
formal:
	@mkdir -p $(BUILD)/formal
	@passed=0; failed=0; \
	for run in $(FORMAL_RUNS); do \
	  rm -rf $(BUILD)/formal/$$run $(BUILD)/formal/$${run}_*; \
	  if (cd formal && $(SBY) -f --prefix ../$(BUILD)/formal/$$run $$run.sby) \
	      > $(BUILD)/formal/$$run.log 2>&1; then \
	    passed=$$((passed + 1)); echo "PASS $$run"; \
	  else \
	    failed=$$((failed + 1)); echo "FAIL $$run (see $(BUILD)/formal/$$run.log)"; \
	  fi; \
	  grep -h "DONE (" $(BUILD)/formal/$$run.log | sed 's/^SBY [0-9:]* //'; \
	done; \
	echo "proofs: $$passed of $$((passed + failed)) passed"; \
	[ $$failed = 0 ] && [ $$passed -gt 0 ]

# Planted faults, each run on its own copy of the tree against its unit test
.PHONY: mutants
mutants:
	@JOBS=$(JOBS) bash dv/mutants/run.sh

# Synthesis with the stock OpenROAD flow. Every product goes under
# build/syn, and the flow reruns from scratch because it does not track
# changes to syn/config.mk.
FLOW_HOME ?= /opt/orfs/flow
PYTHON    ?= python3
STA       ?= sta
SYN_HOME  := $(abspath $(BUILD)/syn)
SYN_FLOW  := $(MAKE) --no-print-directory -C $(FLOW_HOME) \
             DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_HOME)
SYN_OUT   := $(SYN_HOME)/results/asap7/gw_top/base
SYN_RPT   := $(SYN_HOME)/reports/asap7/gw_top/base

synth:
	@mkdir -p $(SYN_HOME)
	@$(SYN_FLOW) clean_synth > /dev/null
	@start=$$(date +%s); \
	  TMPDIR=/tmp $(SYN_FLOW) synth > $(SYN_HOME)/flow.log 2>&1 \
	    || { tail -n 30 $(SYN_HOME)/flow.log; exit 1; }; \
	  echo "synthesis took $$(( $$(date +%s) - start )) s, log in $(SYN_HOME)/flow.log"
	@$(PYTHON) syn/report.py $(SYN_RPT)/synth_stat.txt

sta:
	@test -f $(SYN_OUT)/1_2_yosys.v || { echo "sta: no netlist, run make synth first"; exit 1; }
	@mkdir -p $(SYN_HOME)/sta
	@libs="$$($(SYN_FLOW) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')"; \
	  GW_LIBS="$$libs" GW_NETLIST=$(SYN_OUT)/1_2_yosys.v GW_SDC=$(abspath syn/constraint.sdc) \
	  GW_REPORT=$(SYN_HOME)/sta/paths.rpt \
	  $(STA) -no_init -no_splash -exit syn/sta.tcl > $(SYN_HOME)/sta/sta.log 2>&1; \
	  status=$$?; cat $(SYN_HOME)/sta/sta.log; \
	  echo "full paths in $(SYN_HOME)/sta/paths.rpt"; exit $$status

clean:
	rm -rf $(BUILD)
