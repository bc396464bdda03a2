# OpenROAD flow configuration of one instance at 480 MHz on ASAP7
export PLATFORM    = asap7
export DESIGN_NAME = gw_top
export DESIGN_NICKNAME = gw_top

export GW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(addprefix $(GW_ROOT)/,$(shell cat $(GW_ROOT)/rtl/gw.f))
export SDC_FILE = $(GW_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = -D SYNTHESIS
# Without -noabc the adders map to slow ripple chains
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Each unit below gw_top stays a module of its own for the per-unit cell
# report, and everything inside a unit is flattened into it. Constants still
# cross unit boundaries, but logic behind an unused unit output is kept, so
# the total is a few percent above a flat run.
export SYNTH_CANONICALIZE_TCL = $(GW_ROOT)/syn/keep_units.tcl
export SYNTH_OPT_HIER = 1

# Every macro the RAM wrappers can pick, so a change of RAM shape needs no
# change here
GW_MACROS := $(basename $(notdir $(shell cat $(GW_ROOT)/dv/macros/macros.f)))
export ADDITIONAL_LEFS = $(foreach macro,$(GW_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(GW_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER  = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.50
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
