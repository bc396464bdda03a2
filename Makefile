# Glasswort-SWE lint, elaboration and tests

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
JOBS      ?= $(shell nproc)
BUILD     := build

RTL_F   := rtl/gw.f
MACRO_F := dv/macros/macros.f
CHK_F   := rtl/chk/gw_chk.f
VLT     := rtl/lint/verilator.vlt
MACROS  := $(basename $(notdir $(shell cat $(MACRO_F))))

# Tops to check, each written as top:-Gname=value:...
LINT_TOPS ?= gw_ram_sp:-GDEPTH=16:-GWIDTH=32 gw_ram_sp:-GDEPTH=64:-GWIDTH=256 \
             gw_ram_1r1w:-GDEPTH=32:-GWIDTH=46 gw_ram_1r1w:-GDEPTH=128:-GWIDTH=40
RTL_FILES := $(shell cat $(RTL_F))
ELAB_TOPS ?= $(if $(filter rtl/gw_top.sv,$(RTL_FILES)),gw_top,$(LINT_TOPS))

SLANG_FLAGS   := -q -Wextra -Werror
SIM_FLAGS     := --binary --timing --assert --x-assign unique --x-initial unique $(VLT)
SIM_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+1

TESTS :=
include $(wildcard dv/*/tests.mk)

.PHONY: lint elab test clean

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

clean:
	rm -rf $(BUILD)
