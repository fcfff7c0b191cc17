# ORFS design configuration for amb_t2t on ASAP7
AMB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME = amb_t2t
export DESIGN_NICKNAME ?= amb_t2t

# Sources, with large RAMs mapped to fakeram macros
export VERILOG_FILES = $(addprefix $(AMB_ROOT)/,$(shell sed -e 's://.*::' $(AMB_ROOT)/rtl/amb_t2t.f))
export VERILOG_INCLUDE_DIRS = $(AMB_ROOT)/rtl/include
export VERILOG_DEFINES = -D AMB_RAM_MACROS
export SDC_FILE = $(AMB_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Macros
AMB_MACROS = fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach m,$(AMB_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(AMB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# The state and rule RAMs are plain arrays of equal tiles, which we place in rows because
# the macro placer took over 10 minutes on each of them without finishing
ifneq ($(filter amb_instr_state amb_rule_engine,$(DESIGN_NAME)),)
export MACRO_PLACEMENT_TCL = $(AMB_ROOT)/syn/macro_rows.tcl
endif

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement. The core is kept sparse, so global placement runs without its
# timing- and routability-driven passes to fit a unit's layout in well under an hour,
# and timing is repaired after placement and after clock tree synthesis.
export CORE_UTILIZATION ?= 35
export PLACE_DENSITY ?= 0.55
export GPL_TIMING_DRIVEN ?= 0
export GPL_ROUTABILITY_DRIVEN ?= 0

# Table access carries every unit's 512-bit host read data, over 4,000 pins, so its die
# is sized for the pins rather than for its cells
ifeq ($(DESIGN_NAME),amb_table_access)
export CORE_UTILIZATION = 7
endif

# The gate's extract unit ran out of routing tracks around its six RAM tiles at the default
# density, so its die is larger and its global placement spreads for routability. Its
# payload inputs reach the field capture flops through deep logic, so its placement is
# timing-driven as well. The pin placer put most ports on the bottom edge, below the row of
# RAM tiles, so every payload bit crossed the tiles. The tiles fill the bottom 52 um of the
# die, and the pins are kept off that part of the edges.
ifeq ($(DESIGN_NAME),amb_rg_extract)
export CORE_UTILIZATION = 20
export GPL_ROUTABILITY_DRIVEN = 1
export GPL_TIMING_DRIVEN = 1
export PLACE_PINS_ARGS = -exclude bottom:* -exclude left:0-56 -exclude right:0-56
endif

# The gate's state unit has two rows of RAM tiles along the bottom of its die, 93 um high.
# With ports allowed on every edge, the pin placer put outputs such as rs_position below the
# tiles, so their flops sat above the tiles with a long wire to the port, and the clock tree
# ran a branch down under the tiles to reach the port buffers. The pins are kept off that
# part of the edges.
ifeq ($(DESIGN_NAME),amb_rg_state)
export PLACE_PINS_ARGS = -exclude bottom:* -exclude left:0-97 -exclude right:0-97
endif

# The extractor's first complete layout routed with a BC hold slack of -2.06 ps, because
# detailed routing parasitics differ a little from the estimates that hold repair sees, so
# its hold repair after clock tree synthesis and global routing aims 20 ps past zero
ifeq ($(DESIGN_NAME),amb_field_extract)
export HOLD_SLACK_MARGIN = 20
endif

# Resource sharing ran for over an hour on the per-descriptor state vectors of the
# engine's accept unit without ending, so the engine and that unit are synthesized
# without it
ifneq ($(filter amb_oe amb_oe_accept,$(DESIGN_NAME)),)
export SYNTH_ARGS = -noabc -noshare
endif

# Setup and hold per corner and the routed net count, written beside the final report
export POST_FINAL_REPORT_TCL = $(AMB_ROOT)/scripts/pnr_corners.tcl

# Port budgets of a unit laid out alone, read by constraints.sdc
export AMB_BUDGETS = $(AMB_ROOT)/syn/unit_budgets.sdc
