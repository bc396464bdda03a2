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
GW_BUILDS := gw_top gw_top:-GKECCAK=1 gw_top:-GRIPEMD=1 gw_top:-GKECCAK=1:-GRIPEMD=1 \
             gw_top:-GLOGUP=1 gw_top:-GKECCAK=1:-GRIPEMD=1:-GLOGUP=1
LINT_TOPS ?= $(GW_BUILDS) gw_top:-GINSTANCE_ID=7 \
             gw_ram_sp:-GDEPTH=16:-GWIDTH=32 gw_ram_sp:-GDEPTH=64:-GWIDTH=256 \
             gw_ram_1r1w:-GDEPTH=32:-GWIDTH=46 gw_ram_1r1w:-GDEPTH=128:-GWIDTH=40
RTL_FILES := $(shell cat $(RTL_F))
ELAB_TOPS ?= $(if $(filter rtl/gw_top.sv,$(RTL_FILES)),$(GW_BUILDS),$(LINT_TOPS))

SLANG_FLAGS   := -q -Wextra -Werror
SIM_FLAGS     := --binary --timing --assert --x-assign unique --x-initial unique $(VLT)
SIM_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+1

TESTS :=
include $(wildcard dv/*/tests.mk)

.PHONY: lint elab test coverage clean

lint:
	@for entry in $(LINT_TOPS); do \
	  set -- $$(echo $$entry | tr : ' '); top=$$1; shift; \
	  echo "lint $$top $$*"; \
	  $(VERILATOR) --lint-only --quiet -Wall $(VLT) -f $(RTL_F) -f $(MACRO_F) -f $(CHK_F) \
	    --top-module $$top "$$@" || exit 1; \
	  $(SLANG) $(SLANG_FLAGS) -f $(RTL_F) -f $(MACRO_F) -f $(CHK_F) --top $$top "$$@" || exit 1; \
	done
	@echo "lint every top"
	@$(SLANG) $(SLANG_FLAGS) --allow-toplevel-iface-ports -f $(RTL_F) -f $(MACRO_F) -f $(CHK_F)

# read_slang ties an unassigned variable to X, which check cannot see. X
# inputs of multiplexers are don't-cares, so we drop those and then fail on
# any X constant that is left.
#
# Every output of gw_top must come straight from a flop. The select fails on
# an output that is an alias of an input, or that has a driver cell other than
# a flop, and lists those outputs. An output bit tied to a constant has no
# driver cell and passes, since no path reaches it.
ELAB_PORTS := select -assert-none o:* %a i:* %i %a o:* %i \
              o:* %a %ci1 w:* %d t:\$$*dff* %d %co1 %a o:* %i %u;

elab:
	@mkdir -p $(BUILD)/elab
	@for entry in $(ELAB_TOPS); do \
	  set -- $$(echo $$entry | tr : ' '); top=$$1; shift; \
	  echo "elab $$top $$*"; \
	  ports=; [ $$top != gw_top ] || ports="$(ELAB_PORTS)"; \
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
	    $$ports \
	    stat" || exit 1; \
	done

# Ready paths between units: at most one boundary and no macro pin each. Each
# build is written as name:readies:-Gname=value:..., where readies is how many
# the build has between its units and at its ports.
READY_BUILDS ?= default:41 keccak:41:-GKECCAK=1 ripemd:41:-GRIPEMD=1 full:41:-GKECCAK=1:-GRIPEMD=1 \
                logup:45:-GLOGUP=1 fullx:45:-GKECCAK=1:-GRIPEMD=1:-GLOGUP=1

.PHONY: ready-paths
ready-paths:
	@for entry in $(READY_BUILDS); do \
	  set -- $$(echo $$entry | tr : ' '); name=$$1; readies=$$2; shift 2; \
	  echo "ready paths of the $$name build"; \
	  mkdir -p $(BUILD)/ready_paths/$$name; \
	  GW_RTL_F=$(RTL_F) GW_MACRO_F=$(MACRO_F) GW_WORK=$(BUILD)/ready_paths/$$name \
	  GW_READIES=$$readies GW_PARAMS="$$*" \
	    $(YOSYS) -q -l $(BUILD)/ready_paths/$$name/yosys.log -c dv/scripts/ready_paths.tcl || exit 1; \
	done

test:
	@JOBS=$(JOBS) bash dv/scripts/run_tests.sh $(TESTS)

# Line, branch and cover-point coverage over the top-level tests of every
# build, each with its own seed. The occupancy and logUp rate tests add
# millions of cycles and no new logic, so they are left out. So are the two
# logUp tests on two instances of the build with every path, whose coverage
# build compiles for over 20 minutes and adds no logic that the one-instance
# build lacks, and so are the known failures,
# whose data would count lines of a run that did not pass.
VERILATOR_COVERAGE ?= verilator_coverage
COV_DIR     := $(BUILD)/coverage
COV_KNOWN   := $(patsubst top_%,%,$(filter top_%,$(shell sed 's/\#.*//' dv/known_failures.txt)))
COV_TESTS   := $(filter-out occupancy_% kec_occupancy_% rmd_occupancy_% log_rate% log_two_instances log_id \
                 $(COV_KNOWN),$(TOP_TESTS) \
               $(TOP_KEC_TESTS) $(TOP_RMD_TESTS) $(TOP_LOG_DESC_TESTS) $(TOP_LOG_TESTS))
COV_HARNESS := $(sort $(foreach t,$(COV_TESTS),$(COV_DIR)/verif/top$(or $(top_$t_BUILD),1)/Vgw_harness))
COV_DATA    := $(COV_TESTS:%=$(COV_DIR)/data/%.dat)
COV_BUILD   := $(MAKE) --no-print-directory -j$(JOBS) BUILD=$(COV_DIR) VERIF_JOBS=$(JOBS) \
               VERILATOR="$(VERILATOR) --coverage-line --coverage-user" \
               TOP_EXTRA="dv/coverage/gw_cov_dump.sv dv/coverage/cov_dump.cpp"

coverage:
	@rm -rf $(COV_DIR)/data
	@mkdir -p $(COV_DIR)/data
	@$(COV_BUILD) $(COV_HARNESS) > $(COV_DIR)/build.log 2>&1 || { tail -n 30 $(COV_DIR)/build.log; exit 1; }
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(COV_DATA)
	@$(foreach t,$(filter-out occupancy_% kec_occupancy_% rmd_occupancy_%,$(COV_KNOWN)),echo "left out, known failure: $t";)
	@$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(COV_DATA)
	@$(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotated $(COV_DIR)/merged.dat > /dev/null
	@$(PYTHON) dv/coverage/report.py --data $(COV_DIR)/merged.dat --files $(RTL_F) \
	  --exclusions dv/coverage/exclusions.txt --uncovered $(COV_DIR)/uncovered.txt

$(COV_DIR)/data/%.dat:
	@GW_COVERAGE_FILE=$@.part $(COV_DIR)/verif/top$(or $(top_$*_BUILD),1)/Vgw_harness $(top_$*_ARGS) \
	  > $(COV_DIR)/data/$*.log 2>&1 && grep -q '^PASS' $(COV_DIR)/data/$*.log && mv $@.part $@ \
	  || { echo "coverage run $* failed, see $(COV_DIR)/data/$*.log"; exit 1; }
	@echo "ran $*"

# SymbiYosys proofs. Every task of every file in formal/ is a job of its own
# (a file without tasks is one job), at most $(JOBS) at once, each in its own
# folder under build/formal. A job passes only when sby reports PASS. A bmc
# task reaches its depth and no further, so it is reported as bounded and
# never counted as a proof. The summary line differs from the test target's
# closing line, which stays the one CI reads.
SBY         ?= sby
FORMAL_RUNS ?= $(basename $(notdir $(wildcard formal/*.sby)))
FORMAL_DIR  := $(abspath $(BUILD)/formal)

# One job: run, task (or -), work folder, result line
FORMAL_JOB := run=$$1; task=$$2; [ $$task != - ] || task=; \
  work=$$run$${task:+_$$task}; start=$$(date +%s); \
  (cd formal && $(SBY) -f -d $(FORMAL_DIR)/$$work $$run.sby $$task) > $(FORMAL_DIR)/$$work.log 2>&1; \
  seconds=$$(( $$(date +%s) - start )); \
  status=$$(awk "{ print \$$1; exit }" $(FORMAL_DIR)/$$work/status 2>/dev/null); \
  mode=$$(awk "\$$1 == \"mode\" { print \$$2 }" $(FORMAL_DIR)/$$work/config.sby 2>/dev/null); \
  depth=$$(awk "\$$1 == \"depth\" { print \$$2 }" $(FORMAL_DIR)/$$work/config.sby 2>/dev/null); \
  if [ "$$status" = PASS ] && [ "$$mode" = bmc ]; then \
    line="BOUNDED $$work $$seconds s (sby PASS to depth $${depth:-20})"; \
  elif [ "$$status" = PASS ] && [ "$$mode" = cover ]; then \
    line="COVERED $$work $$seconds s (sby PASS, every cover reached)"; \
  elif [ "$$status" = PASS ]; then \
    line="PASS $$work $$seconds s (sby PASS, $$mode)"; \
  else \
    line="FAIL $$work $$seconds s (sby $${status:-gave no status}, see $(FORMAL_DIR)/$$work.log)"; \
  fi; \
  echo "$$line" > $(FORMAL_DIR)/$$work.result; echo "$$line"

.PHONY: formal formal-bugs
formal:
	@rm -rf $(FORMAL_DIR)
	@mkdir -p $(FORMAL_DIR)
	@for run in $(FORMAL_RUNS); do \
	  tasks=$$(cd formal && $(SBY) --dumptasks $$run.sby) || exit 1; \
	  for task in $${tasks:--}; do echo "$$run $$task"; done; \
	done > $(FORMAL_DIR)/jobs
	@xargs -P $(JOBS) -L 1 sh -c '$(FORMAL_JOB)' job < $(FORMAL_DIR)/jobs
	@cat $(FORMAL_DIR)/*.result 2>/dev/null | awk ' \
	  $$1 == "BOUNDED" { bounded++ } $$1 == "COVERED" { covered++ } $$1 == "PASS" { passed++ } \
	  END { \
	    printf "proofs: %d of %d passed\n", passed, jobs - bounded - covered; \
	    if (bounded) printf "bounded runs: %d passed to their depth\n", bounded; \
	    if (covered) printf "cover runs: %d reached every cover\n", covered; \
	    exit (jobs == 0 || passed + bounded + covered != jobs) }' \
	  jobs=$$(wc -l < $(FORMAL_DIR)/jobs)

# Deliberate test bugs of formal/bugs/bugs.tsv, each on a copy of the tree
formal-bugs:
	@JOBS=$(JOBS) SBY=$(SBY) BUILD=$(BUILD) bash formal/bugs/run.sh

# Everything CI runs. The proofs and the deliberate bugs run beside the other
# targets, because the longest proof keeps one core busy for several minutes
# that the rest of the run would otherwise wait for, and so do lint, elab and
# ready-paths, each of which works through the builds one at a time. Their output follows the
# rest, and any failure fails the whole.
.PHONY: ci
ci:
	@mkdir -p $(BUILD)
	@( $(MAKE) --no-print-directory formal formal-bugs > $(BUILD)/ci_proofs.log 2>&1; \
	   echo $$? > $(BUILD)/ci_proofs.status ) & \
	  $(MAKE) --no-print-directory -j3 --output-sync=target lint elab ready-paths && \
	  $(MAKE) --no-print-directory test coverage mutants; status=$$?; \
	  wait; cat $(BUILD)/ci_proofs.log; \
	  [ $$status = 0 ] && [ "$$(cat $(BUILD)/ci_proofs.status 2>/dev/null)" = 0 ]

# Planted faults, each run on its own copy of the tree against its unit test
.PHONY: mutants
mutants:
	@JOBS=$(JOBS) bash dv/mutants/run.sh

# Synthesis, timing and layout with the stock OpenROAD flow, outside CI. Every
# run has a work folder of its own under build/flow, and synthesis reruns from
# scratch because the flow does not track changes to syn/config.mk.
#   SYNTH_RUNS  flat (the figure that counts), units (per-unit breakdown),
#               keccak, ripemd and full (the flat runs of the builds with the
#               Keccak path, the RIPEMD-160 path and both), logup (the logUp
#               path alone) and fullx (every path, logUp included), or any
#               of them
#   PNR_TOPS    gw_top, or units for every unit of gw_top as its own top, or
#               a list of tops
#   GW_KECCAK   1 lays the tops out as the Keccak build elaborates them, in
#               folders of their own under build/flow/keccak
#   GW_RIPEMD   1 lays them out as the RIPEMD-160 build elaborates them,
#               under build/flow/ripemd, and with GW_KECCAK=1 as the build
#               with every path does, under build/flow/full
FLOW_HOME  ?= /opt/orfs/flow
PYTHON     ?= python3
STA        ?= sta
NUM_CORES  ?= 2
SYNTH_RUNS ?= flat units keccak ripemd full logup fullx
PNR_TOPS   ?= gw_top
GW_UNITS   := gw_regs gw_desc gw_rdma gw_pad gw_sched gw_round gw_result gw_decomp gw_mult gw_tile gw_fenc gw_wdma
GW_KECCAK  ?= 0
GW_RIPEMD  ?= 0
# Units that elaborate differently in the Keccak build, and gw_keccak itself
GW_KECCAK_UNITS := gw_regs gw_desc gw_pad gw_result gw_decomp gw_mult gw_keccak
# Units that elaborate differently in the RIPEMD-160 build, and those that
# the build with every path elaborates differently from both others
GW_RIPEMD_UNITS := gw_regs gw_desc gw_pad gw_sched gw_round gw_result gw_decomp
GW_FULL_UNITS   := gw_regs gw_desc gw_pad gw_result gw_decomp
FLOW_DIR   := $(abspath $(BUILD)/flow)
# The flow runs one step at a time. Its rule for 1_2_yosys.v names the .sdc as
# a second target, so with job slots free (make synth runs under -j3) it would
# start two identical Yosys runs that write the same netlist and reports.
# .NOTPARALLEL comes in through --eval because -j1 in a submake prints a
# jobserver warning.
FLOW        = env TMPDIR=/tmp $(MAKE) --eval=.NOTPARALLEL: --no-print-directory -C $(FLOW_HOME) \
              DESIGN_CONFIG=$(abspath syn/config.mk) NUM_CORES=$(NUM_CORES)
FLAT_HOME  := $(FLOW_DIR)/gw_top
FLAT_OUT   := $(FLAT_HOME)/results/asap7/gw_top/base
FLAT_RPT   := $(FLAT_HOME)/reports/asap7/gw_top/base
UNITS_HOME := $(FLOW_DIR)/units
UNITS_RPT  := $(UNITS_HOME)/reports/asap7/gw_top/base
KECCAK_HOME := $(FLOW_DIR)/gw_top_keccak
KECCAK_RPT  := $(KECCAK_HOME)/reports/asap7/gw_top/base
RIPEMD_HOME := $(FLOW_DIR)/gw_top_ripemd
RIPEMD_RPT  := $(RIPEMD_HOME)/reports/asap7/gw_top/base
FULL_HOME  := $(FLOW_DIR)/gw_top_full
FULL_RPT   := $(FULL_HOME)/reports/asap7/gw_top/base
LOGUP_HOME := $(FLOW_DIR)/gw_top_logup
LOGUP_RPT  := $(LOGUP_HOME)/reports/asap7/gw_top/base
FULLX_HOME := $(FLOW_DIR)/gw_top_fullx
FULLX_RPT  := $(FULLX_HOME)/reports/asap7/gw_top/base
NETLIST    := $(FLAT_OUT)/1_2_yosys.v

.PHONY: synth synth-flat synth-units synth-keccak synth-ripemd synth-full synth-logup synth-fullx \
        sta pnr gate

synth:
	@$(MAKE) --no-print-directory -j3 $(addprefix synth-,$(SYNTH_RUNS))
	@$(PYTHON) syn/report.py $(if $(filter flat,$(SYNTH_RUNS)),--flat $(FLAT_RPT)/synth_stat.txt) \
	  $(if $(filter units,$(SYNTH_RUNS)),--units $(UNITS_RPT)/synth_stat.txt) \
	  $(if $(filter keccak,$(SYNTH_RUNS)),--keccak $(KECCAK_RPT)/synth_stat.txt) \
	  $(if $(filter ripemd,$(SYNTH_RUNS)),--ripemd $(RIPEMD_RPT)/synth_stat.txt) \
	  $(if $(filter full,$(SYNTH_RUNS)),--full $(FULL_RPT)/synth_stat.txt) \
	  $(if $(filter logup,$(SYNTH_RUNS)),--logup $(LOGUP_RPT)/synth_stat.txt) \
	  $(if $(filter fullx,$(SYNTH_RUNS)),--fullx $(FULLX_RPT)/synth_stat.txt)

synth-flat: WORK_HOME := $(FLAT_HOME)
synth-units: WORK_HOME := $(UNITS_HOME)
synth-units: FLOW_ARGS := GW_KEEP_UNITS=1
synth-keccak: WORK_HOME := $(KECCAK_HOME)
synth-keccak: FLOW_ARGS := GW_KECCAK=1
synth-ripemd: WORK_HOME := $(RIPEMD_HOME)
synth-ripemd: FLOW_ARGS := GW_RIPEMD=1
synth-full: WORK_HOME := $(FULL_HOME)
synth-full: FLOW_ARGS := GW_KECCAK=1 GW_RIPEMD=1
synth-logup: WORK_HOME := $(LOGUP_HOME)
synth-logup: FLOW_ARGS := GW_LOGUP=1
synth-fullx: WORK_HOME := $(FULLX_HOME)
synth-fullx: FLOW_ARGS := GW_KECCAK=1 GW_RIPEMD=1 GW_LOGUP=1
synth-flat synth-units synth-keccak synth-ripemd synth-full synth-logup synth-fullx:
	@mkdir -p $(WORK_HOME)
	@$(FLOW) WORK_HOME=$(WORK_HOME) $(FLOW_ARGS) clean_synth > /dev/null
	@echo "synthesis ($(@:synth-%=%)) started, log in $(WORK_HOME)/synth.log"
	@start=$$(date +%s); \
	  $(FLOW) WORK_HOME=$(WORK_HOME) $(FLOW_ARGS) synth > $(WORK_HOME)/synth.log 2>&1 \
	    || { tail -n 30 $(WORK_HOME)/synth.log; exit 1; }; \
	  echo "synthesis ($(@:synth-%=%)) took $$(( $$(date +%s) - start )) s"


sta:
	@test -f $(NETLIST) || { echo "sta: no netlist, run make synth first"; exit 1; }
	@mkdir -p $(FLOW_DIR)/sta
	@libs="$$($(FLOW) WORK_HOME=$(FLAT_HOME) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')"; \
	  status=0; \
	  for home in $(FLAT_HOME) $(foreach home,$(KECCAK_HOME) $(RIPEMD_HOME) $(FULL_HOME) $(LOGUP_HOME) $(FULLX_HOME), \
	                $(if $(wildcard $(home)/results/asap7/gw_top/base/1_2_yosys.v),$(home))); do \
	    name=$$(basename $$home); echo "timing of $$name"; \
	    GW_LIBS="$$libs" GW_NETLIST=$$home/results/asap7/gw_top/base/1_2_yosys.v \
	    GW_SDC=$(abspath syn/constraint.sdc) GW_REPORT=$(FLOW_DIR)/sta/$$name.rpt \
	    $(STA) -no_init -no_splash -exit syn/sta.tcl > $(FLOW_DIR)/sta/$$name.log 2>&1 || status=1; \
	    cat $(FLOW_DIR)/sta/$$name.log; \
	    echo "full paths in $(FLOW_DIR)/sta/$$name.rpt"; \
	  done; exit $$status

# Floorplan, placement, clock tree, global and detailed route and the flow's
# final report for each top in turn. gw_top lays out the netlist of make
# synth of its build when it is up to date, and every other top is
# synthesized flat in its own folder.
ifeq ($(GW_KECCAK)$(GW_RIPEMD),11)
PNR_UNITS    := $(GW_FULL_UNITS)
PNR_DIR      := $(FLOW_DIR)/full
PNR_TOP_HOME := $(FULL_HOME)
else ifeq ($(GW_RIPEMD),1)
PNR_UNITS    := $(GW_RIPEMD_UNITS)
PNR_DIR      := $(FLOW_DIR)/ripemd
PNR_TOP_HOME := $(RIPEMD_HOME)
else ifeq ($(GW_KECCAK),1)
PNR_UNITS    := $(GW_KECCAK_UNITS)
PNR_DIR      := $(FLOW_DIR)/keccak
PNR_TOP_HOME := $(KECCAK_HOME)
else
PNR_UNITS    := $(GW_UNITS)
PNR_DIR      := $(FLOW_DIR)
PNR_TOP_HOME := $(FLAT_HOME)
endif
PNR_LIST := $(if $(filter units,$(PNR_TOPS)),$(PNR_UNITS) $(filter-out units,$(PNR_TOPS)),$(PNR_TOPS))

# A unit top takes its port budgets from the build's gw_top synthesized with
# units kept, which is made again when it is missing or older than the RTL
PNR_KEPT_HOME   := $(if $(filter $(FLOW_DIR),$(PNR_DIR)),$(UNITS_HOME),$(PNR_DIR)/units)
PNR_KEPT        := $(PNR_KEPT_HOME)/results/asap7/gw_top/base/1_2_yosys.v
PNR_BUDGET_DIR  := $(PNR_DIR)/budget
PNR_BUDGET      := $(PNR_BUDGET_DIR)/budget.log
PNR_UNIT_TOPS   := $(filter-out gw_top,$(PNR_LIST))

$(PNR_KEPT): $(shell cat rtl/gw.f) syn/config.mk syn/keep_units.tcl
	@mkdir -p $(PNR_KEPT_HOME)
	@$(FLOW) WORK_HOME=$(PNR_KEPT_HOME) GW_KEEP_UNITS=1 GW_KECCAK=$(GW_KECCAK) GW_RIPEMD=$(GW_RIPEMD) \
	  clean_synth > /dev/null
	@echo "synthesis with units kept started, log in $(PNR_KEPT_HOME)/synth.log"
	@start=$$(date +%s); \
	  $(FLOW) WORK_HOME=$(PNR_KEPT_HOME) GW_KEEP_UNITS=1 GW_KECCAK=$(GW_KECCAK) GW_RIPEMD=$(GW_RIPEMD) \
	    synth > $(PNR_KEPT_HOME)/synth.log 2>&1 || { tail -n 30 $(PNR_KEPT_HOME)/synth.log; exit 1; }; \
	  echo "synthesis with units kept took $$(( $$(date +%s) - start )) s"

$(PNR_BUDGET): $(PNR_KEPT) syn/budget.tcl syn/constraint.sdc
	@rm -rf $(PNR_BUDGET_DIR)
	@mkdir -p $(PNR_BUDGET_DIR)
	@GW_WC_LIBS="$$($(FLOW) WORK_HOME=$(PNR_KEPT_HOME) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  GW_BC_LIBS="$$($(FLOW) WORK_HOME=$(PNR_KEPT_HOME) print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')" \
	  GW_NETLIST=$(PNR_KEPT) GW_SDC=$(abspath syn/constraint.sdc) GW_BUDGET_DIR=$(PNR_BUDGET_DIR) \
	  $(STA) -no_init -no_splash -exit syn/budget.tcl > $(PNR_BUDGET).tmp 2>&1; \
	  status=$$?; grep '^budget:' $(PNR_BUDGET).tmp; \
	  [ $$status = 0 ] || { tail -n 5 $(PNR_BUDGET).tmp; exit 1; }
	@mv $(PNR_BUDGET).tmp $(PNR_BUDGET)

pnr: $(if $(PNR_UNIT_TOPS),$(PNR_BUDGET))
	@for top in $(PNR_LIST); do \
	  home=$(PNR_DIR)/$$top; \
	  [ $$top != gw_top ] || home=$(PNR_TOP_HOME); \
	  mkdir -p $$home; \
	  budget=; \
	  if [ $$top != gw_top ]; then \
	    budget=$(PNR_BUDGET_DIR)/$$top.tcl; \
	    [ -f $$budget ] || { echo "pnr: no port budget for $$top in $(PNR_BUDGET_DIR)"; exit 1; }; \
	  fi; \
	  flow="env GW_PORT_BUDGET=$$budget $(FLOW) WORK_HOME=$$home DESIGN_NAME=$$top GW_KECCAK=$(GW_KECCAK) GW_RIPEMD=$(GW_RIPEMD)"; \
	  echo "layout of $$top started, log in $$home/pnr.log"; \
	  start=$$(date +%s); \
	  clean="clean_floorplan clean_place clean_cts clean_route clean_finish"; \
	  [ $$top = gw_top ] || clean="clean_synth $$clean"; \
	  $$flow $$clean > /dev/null && \
	  $$flow finish > $$home/pnr.log 2>&1 \
	    || { tail -n 30 $$home/pnr.log; exit 1; }; \
	  echo "layout of $$top took $$(( $$(date +%s) - start )) s"; \
	  $(PYTHON) syn/pnr_report.py --top $$top $${budget:+--budget $$budget} $$home || exit 1; \
	done

# Gate level on the flat netlist of make synth, with the platform's cell
# models and the macro models: one top-level test on the C++ harness, and a
# reset from unknown state in Icarus with every control output checked.
# GW_KECCAK=1 takes the Keccak build's netlist and harness instead, and
# GW_FULL=1 those of the build with every path.
GW_FULL    ?= 0
ICARUS     ?= iverilog
VVP        ?= vvp
GATE_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_LIBS   = $(wildcard $(GATE_CELLS)/*RVT*.v) $(GATE_CELLS)/empty.v
# Verilator updates a flop built from the platform's sequential UDP tables in
# the same edge as the flop that feeds it, so the Verilator run takes the
# flops from the platform's dff.v and our own model of DFFHQx4 instead
GATE_VLT_LIBS = $(filter-out $(wildcard $(GATE_CELLS)/*SEQ*.v),$(GATE_LIBS)) $(GATE_CELLS)/dff.v dv/gate/gw_gate_dff.v
ifeq ($(GW_FULL),1)
GATE_NETLIST := $(FULL_HOME)/results/asap7/gw_top/base/1_2_yosys.v
GATE_DIR     := $(abspath $(BUILD)/gate/full)
GATE_HARNESS := topf1
GATE_ARGS    ?= +test=accept +seed=302 +hash=ripemd +cont +batch=1:2:100 +batch=1:1:100 +tag=_gate_full
else ifeq ($(GW_KECCAK),1)
GATE_NETLIST := $(KECCAK_HOME)/results/asap7/gw_top/base/1_2_yosys.v
GATE_DIR     := $(abspath $(BUILD)/gate/keccak)
GATE_HARNESS := topk1
GATE_ARGS    ?= +test=accept +seed=301 +hash=both +batch=1:1:100 +batch=1:1:100 +tag=_gate_kec
else
GATE_NETLIST := $(NETLIST)
GATE_DIR     := $(abspath $(BUILD)/gate)
GATE_HARNESS := top1
GATE_ARGS    ?= +test=accept +seed=101 +batch=2:2:200 +tag=_gate
endif
GATE_BIN := $(GATE_DIR)/verif/$(GATE_HARNESS)/Vgw_harness

.PHONY: gate-harness gate-reset

# Both halves run even when one fails
gate:
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST), run make synth first"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@$(MAKE) --no-print-directory -k gate-harness gate-reset

gate-harness:
	@rm -f $(GATE_BIN)
	@echo "gate: building the harness on the netlist, log in $(GATE_DIR)/harness_build.log"
	@$(MAKE) --no-print-directory VERIF_BUILD=$(GATE_DIR)/verif VERIF_JOBS=$(JOBS) VLT= \
	  VERILATOR="$(VERILATOR) -Wno-SPECIFYIGN -Wno-PINNOTFOUND" \
	  TOP_SOURCES="rtl/gw_pkg.sv $(GATE_NETLIST) $(GATE_VLT_LIBS) -f $(MACRO_F)" \
	  $(GATE_BIN) > $(GATE_DIR)/harness_build.log 2>&1 \
	  || { tail -n 30 $(GATE_DIR)/harness_build.log; exit 1; }
	@$(GATE_BIN) +verilator+rand+reset+2 $(GATE_ARGS) > $(GATE_DIR)/harness.log 2>&1; \
	  status=$$?; tail -n 5 $(GATE_DIR)/harness.log; \
	  [ $$status = 0 ] && grep -q '^PASS' $(GATE_DIR)/harness.log \
	  || { echo "gate: harness test failed, see $(GATE_DIR)/harness.log"; exit 1; }

gate-reset:
	@$(ICARUS) -g2012 -o $(GATE_DIR)/reset.vvp -s tb_gate_reset dv/gate/tb_gate_reset.sv \
	  $(GATE_NETLIST) $(GATE_LIBS) $(shell cat $(MACRO_F)) > $(GATE_DIR)/reset_build.log 2>&1 \
	  || { tail -n 30 $(GATE_DIR)/reset_build.log; exit 1; }
	@$(VVP) -n $(GATE_DIR)/reset.vvp > $(GATE_DIR)/reset.log 2>&1; \
	  status=$$?; cat $(GATE_DIR)/reset.log; \
	  [ $$status = 0 ] && grep -q '^PASS gate_reset' $(GATE_DIR)/reset.log

clean:
	rm -rf $(BUILD)
