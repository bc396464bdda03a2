# OpenROAD flow configuration, 480 MHz on ASAP7
export PLATFORM = asap7

# gw_top by default. A unit of gw_top can be the top for unit-by-unit layout.
export DESIGN_NAME     ?= gw_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

export GW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(addprefix $(GW_ROOT)/,$(shell cat $(GW_ROOT)/rtl/gw.f))
export SDC_FILE = $(GW_ROOT)/syn/constraint.sdc

# A unit taken as the top has interface ports, which slang then splits into
# one port per interface member (cfg.start and so on)
export SYNTH_HDL_FRONTEND = slang
# GW_KECCAK=1 elaborates the top as the build with the Keccak-256 and SHA3-256
# path does. gw_top and the units with a KECCAK parameter take KECCAK=1, and
# gw_mult takes the lane buffer depth that gw_top gives it in that build.
# GW_RIPEMD=1 likewise gives RIPEMD=1 to gw_top and the units with a RIPEMD
# parameter, and both together make the full build. Every other unit
# elaborates the same in every build.
GW_KECCAK ?= 0
GW_KECCAK_PARAMS := KECCAK=1
ifeq ($(DESIGN_NAME),gw_mult)
GW_KECCAK_PARAMS := LANE_DEPTH=4
else ifeq ($(filter gw_top gw_regs gw_desc gw_pad gw_result gw_decomp,$(DESIGN_NAME)),)
GW_KECCAK_PARAMS :=
endif
GW_RIPEMD ?= 0
GW_RIPEMD_PARAMS := $(if $(filter gw_top gw_regs gw_desc gw_pad gw_sched gw_round gw_result \
                      gw_decomp,$(DESIGN_NAME)),RIPEMD=1)
# GW_LOGUP=1 gives LOGUP=1 to gw_top and the units with a LOGUP parameter,
# alone or with the two above
GW_LOGUP ?= 0
GW_LOGUP_PARAMS := $(if $(filter gw_top gw_regs gw_desc gw_decomp gw_mult gw_wdma, \
                     $(DESIGN_NAME)),LOGUP=1)
export SYNTH_SLANG_ARGS = -D SYNTHESIS --allow-toplevel-iface-ports \
  $(if $(filter 1,$(GW_KECCAK)),$(addprefix -G ,$(GW_KECCAK_PARAMS))) \
  $(if $(filter 1,$(GW_RIPEMD)),$(addprefix -G ,$(GW_RIPEMD_PARAMS))) \
  $(if $(filter 1,$(GW_LOGUP)),$(addprefix -G ,$(GW_LOGUP_PARAMS)))
# Without -noabc the adders map to slow ripple chains
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# GW_KEEP_UNITS=1 keeps each unit below the top as a module of its own for
# the per-unit breakdown. Constants still cross unit boundaries, but logic
# behind an unused unit output stays, so the total is above the flat run.
# Pass-through buffers are left out because a flat netlist has none.
GW_KEEP_UNITS ?= 0
ifeq ($(GW_KEEP_UNITS),1)
export SYNTH_CANONICALIZE_TCL = $(GW_ROOT)/syn/keep_units.tcl
export SYNTH_OPT_HIER = 1
export SYNTH_INSBUF = 0
endif

# Every macro the RAM wrappers can pick, so a change of RAM shape needs no
# change here
GW_MACROS := $(basename $(notdir $(shell cat $(GW_ROOT)/dv/macros/macros.f)))
export ADDITIONAL_LEFS = $(foreach macro,$(GW_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(GW_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER  = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan by top. gw_top and gw_tile carry more macro edge than a square
# core has, so their macros go in columns on the left and right core edges
# with the pins facing in, and the die is sized to hold the columns. Macros
# in a column stand 1 um apart, because abutted ones left the router M2 and
# M4 spacing faults at the pins next to each abutment.
# Ports then stay off the left and right edges, which the columns cover up
# to M4. One column an edge made gw_top 670 um high, with 120 ps of clock
# skew between the tile macros and gw_fenc, so gw_top takes two an edge.
ifeq ($(DESIGN_NAME),gw_top)
export DIE_AREA  = 0 0 248 350
export CORE_AREA = 2 2 246 348
export GW_MACRO_COLUMNS = 2
export GW_MACRO_CHANNEL = 20
else ifeq ($(DESIGN_NAME),gw_tile)
export DIE_AREA  = 0 0 84 368
export CORE_AREA = 2 2 82 366
else ifeq ($(DESIGN_NAME),gw_wdma)
# 2,146 port bits at two tracks (96 nm) apart, with room to spare at the
# corners, need about 260 um of die edge
export DIE_AREA  = 0 0 90 90
export CORE_AREA = 2 2 88 88
else ifeq ($(DESIGN_NAME),gw_result)
# 935 port bits, more than the edge of a 40% utilization core holds
export DIE_AREA  = 0 0 40 40
export CORE_AREA = 2 2 38 38
else ifeq ($(DESIGN_NAME),gw_desc)
# 1,898 port bits, the same case
export DIE_AREA  = 0 0 60 60
export CORE_AREA = 2 2 58 58
else ifeq ($(DESIGN_NAME)$(GW_KECCAK),gw_mult1)
# Eight table macros in one column an edge, 139 um high, beside 11,700 cells
# and 788 port bits on the top and bottom edges
export DIE_AREA  = 0 0 64 144
export CORE_AREA = 2 2 62 142
else ifeq ($(DESIGN_NAME)$(GW_KECCAK),gw_decomp1)
# 1,130 port bits around 5,200 cells
export DIE_AREA  = 0 0 50 50
export CORE_AREA = 2 2 48 48
else
export CORE_UTILIZATION = 40
endif
ifneq ($(filter gw_top gw_tile gw_mult1,$(DESIGN_NAME) $(DESIGN_NAME)$(GW_KECCAK)),)
export MACRO_PLACEMENT_TCL = $(GW_ROOT)/syn/macro_place.tcl
export GW_MACRO_GAP        = 1
export PLACE_PINS_ARGS     = -exclude left:* -exclude right:*
endif

export PLACE_DENSITY    = 0.50
# Hold is repaired to 20 ps above zero. The macros demand 50 ps of hold and
# their clock pins see extra tree latency, and a repair that stops at zero
# can tip negative once detailed-route parasitics are extracted.
export HOLD_SLACK_MARGIN = 20
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# Unrouted nets and slack at each corner, for the layout report
export POST_FINAL_REPORT_TCL = $(GW_ROOT)/syn/signoff.tcl
