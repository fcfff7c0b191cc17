# Synthesis and layout through the OpenROAD flow scripts
FLOW_HOME ?= /opt/orfs/flow
ROOT := $(abspath ..)
export TMPDIR := /tmp
NUM_CORES ?= $(shell nproc)

ORFS = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(ROOT)/syn/config.mk NUM_CORES=$(NUM_CORES)

# Layout sizes
FEED_AW_PNR = 3
INSTR_AW_PNR = 8
TMPL_AW_PNR = 4
PNR_PARAMS = FEED_AW $(FEED_AW_PNR) INSTR_AW $(INSTR_AW_PNR) TMPL_AW $(TMPL_AW_PNR)

# Units laid out one at a time, with the size parameters each one takes
UNITS = amb_rx_mac amb_hdr_parser amb_field_extract amb_price_scale amb_instr_lookup \
  amb_instr_state amb_rule_engine amb_commit_ctrl amb_order_builder amb_tx_mac \
  amb_regs amb_table_access
PARAMS_amb_rx_mac =
PARAMS_amb_hdr_parser = FEED_AW $(FEED_AW_PNR)
PARAMS_amb_field_extract = FEED_AW $(FEED_AW_PNR)
PARAMS_amb_price_scale = FEED_AW $(FEED_AW_PNR)
PARAMS_amb_instr_lookup = INSTR_AW $(INSTR_AW_PNR)
PARAMS_amb_instr_state = FEED_AW $(FEED_AW_PNR) INSTR_AW $(INSTR_AW_PNR)
PARAMS_amb_rule_engine = $(PNR_PARAMS)
PARAMS_amb_commit_ctrl = TMPL_AW $(TMPL_AW_PNR)
PARAMS_amb_order_builder = TMPL_AW $(TMPL_AW_PNR)
PARAMS_amb_tx_mac =
PARAMS_amb_regs =
PARAMS_amb_table_access = $(PNR_PARAMS)

SYNTH_RESULT = $(ROOT)/build/syn/full/results/asap7/amb_t2t/base
HIER_WORK = $(ROOT)/build/syn/hier
HIER_RESULT = $(HIER_WORK)/results/asap7/amb_t2t_hier/base
UNIT_WORK = $(ROOT)/build/syn/units
LIB_FILES_OF = $$($(ORFS) WORK_HOME=$(1) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')

.PHONY: synth sta synth-rg sta-rg synth-oe sta-oe synth-reduced budgets place-block place-block-run pnr units $(UNITS) clean

# Every block at full size, each timed before placement. The blocks run one after the
# other, and the first one whose synthesis or timing fails stops the run.
synth:
	$(MAKE) synth-t2t
	$(MAKE) synth-rg
	$(MAKE) synth-oe

# The timing log must give a worst setup slack and a TNS that parse, a path for every unit
# named, and no negative slack
SYNTH_CHECK = python3 $(ROOT)/scripts/synth_check.py

.PHONY: synth-t2t

synth-t2t:
	$(ORFS) WORK_HOME=$(ROOT)/build/syn/full synth synth-report
	$(MAKE) sta

# Data-path timing of the synthesized netlist, see sta_synth.tcl
sta:
	mkdir -p $(ROOT)/build/sta
	rm -f $(ROOT)/build/sta/synth.log
	LIB_FILES="$(call LIB_FILES_OF,$(ROOT)/build/syn/full)" \
	  PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 SYNTH_RESULT=$(SYNTH_RESULT) \
	  openroad -exit -no_init sta_synth.tcl | tee $(ROOT)/build/sta/synth.log
	$(SYNTH_CHECK) $(ROOT)/build/sta/synth.log

# The risk gate at full size, with its own file list and top-level constraints, timed the
# same way as Amber-T2T
RG_WORK = $(ROOT)/build/syn/rg
RG_RESULT = $(RG_WORK)/results/asap7/amb_rg/base
RG_FILES = $(addprefix $(ROOT)/,$(shell sed -e 's://.*::' $(ROOT)/rtl/amb_rg.f))
RG_ORFS = $(ORFS) WORK_HOME=$(RG_WORK) DESIGN_NAME=amb_rg DESIGN_NICKNAME=amb_rg \
  VERILOG_FILES="$(RG_FILES)" SDC_FILE=$(ROOT)/syn/constraints_rg.sdc

# The gate's own units, each reported with its worst path
RG_STA_UNITS = u_delay u_parser u_extract u_state u_check u_verdict u_regs

synth-rg:
	$(RG_ORFS) synth synth-report
	$(MAKE) sta-rg

sta-rg:
	mkdir -p $(ROOT)/build/sta
	rm -f $(ROOT)/build/sta/synth_rg.log
	LIB_FILES="$(call LIB_FILES_OF,$(RG_WORK))" \
	  PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 SYNTH_RESULT=$(RG_RESULT) \
	  STA_UNITS="$(RG_STA_UNITS)" \
	  openroad -exit -no_init sta_synth.tcl | tee $(ROOT)/build/sta/synth_rg.log
	$(SYNTH_CHECK) $(ROOT)/build/sta/synth_rg.log $(RG_STA_UNITS)

# The order-entry engine at full size, timed the same way, with the worst path of each unit
OE_WORK = $(ROOT)/build/syn/oe
OE_RESULT = $(OE_WORK)/results/asap7/amb_oe/base
OE_FILES = $(addprefix $(ROOT)/,$(shell sed -e 's://.*::' $(ROOT)/rtl/amb_oe.f))
OE_ORFS = $(ORFS) WORK_HOME=$(OE_WORK) DESIGN_NAME=amb_oe DESIGN_NICKNAME=amb_oe \
  VERILOG_FILES="$(OE_FILES)" SDC_FILE=$(ROOT)/syn/constraints_oe.sdc
OE_STA_UNITS = u_parser u_receive u_deliver u_accept u_conn u_sched u_tx u_regs

synth-oe:
	$(OE_ORFS) synth synth-report
	$(MAKE) sta-oe

sta-oe:
	mkdir -p $(ROOT)/build/sta
	rm -f $(ROOT)/build/sta/synth_oe.log
	LIB_FILES="$(call LIB_FILES_OF,$(OE_WORK))" \
	  PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 SYNTH_RESULT=$(OE_RESULT) \
	  STA_UNITS="$(OE_STA_UNITS)" \
	  openroad -exit -no_init sta_synth.tcl | tee $(ROOT)/build/sta/synth_oe.log
	$(SYNTH_CHECK) $(ROOT)/build/sta/synth_oe.log $(OE_STA_UNITS)

# Whole block at the layout sizes, flat, for the gate-level checks
synth-reduced:
	$(ORFS) WORK_HOME=$(ROOT)/build/syn/reduced DESIGN_NICKNAME=amb_t2t_reduced \
	  VERILOG_TOP_PARAMS="$(PNR_PARAMS)" synth

# Unit boundary budgets from the whole block at the layout sizes, kept hierarchical.
# The result is committed as unit_budgets.sdc and regenerated only when unit interfaces
# or their logic change.
budgets:
	$(ORFS) WORK_HOME=$(HIER_WORK) DESIGN_NICKNAME=amb_t2t_hier \
	  VERILOG_TOP_PARAMS="$(PNR_PARAMS)" SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=2000 synth
	LIB_FILES="$(call LIB_FILES_OF,$(HIER_WORK))" RTL_DIR=$(ROOT)/rtl \
	  NETLIST=$(HIER_RESULT)/1_2_yosys.v TOP_SDC=$(ROOT)/syn/constraints.sdc \
	  BUDGETS_OUT=$(ROOT)/syn/unit_budgets.sdc DESIGN_NAME=amb_t2t \
	  sta -exit -no_init budgets.tcl

# Whole block at the layout sizes through global placement, on the synth-reduced netlist,
# then the worst setup paths between units. BLOCK=<unit> places one unit instead,
# and its submodules count as the units.
BLOCK ?= amb_t2t
PLACE_LIMIT ?= 2h
ifeq ($(BLOCK),amb_t2t)
BLOCK_WORK = $(ROOT)/build/syn/reduced
BLOCK_NICKNAME = amb_t2t_reduced
BLOCK_PARAMS = $(PNR_PARAMS)
else
BLOCK_WORK = $(ROOT)/build/syn/block
BLOCK_NICKNAME = $(BLOCK)
BLOCK_PARAMS = $(PARAMS_$(BLOCK))
endif
# The floorplan's setup repair is turned off with a large negative margin, because the
# synchronized reset is one unbuffered net until placement and fails every recovery check.
BLOCK_FLOW = $(ORFS) WORK_HOME=$(BLOCK_WORK) DESIGN_NAME=$(BLOCK) \
  DESIGN_NICKNAME=$(BLOCK_NICKNAME) VERILOG_TOP_PARAMS="$(BLOCK_PARAMS)" \
  MACRO_PLACEMENT_TCL=$(ROOT)/syn/macro_rows.tcl SETUP_SLACK_MARGIN=-1000000 \
  GPL_TIMING_DRIVEN=0 GPL_ROUTABILITY_DRIVEN=0
BLOCK_VAR = $$($(BLOCK_FLOW) print-$(1) | sed -n 's/^$(1): //p')
BLOCK_RESULT = $(BLOCK_WORK)/results/asap7/$(BLOCK_NICKNAME)/base
BLOCK_REPORT = $(BLOCK_WORK)/reports/asap7/$(BLOCK_NICKNAME)/base/3_3_unit_paths.rpt

place-block:
	@nice timeout -k 1m $(PLACE_LIMIT) $(MAKE) place-block-run; status=$$?; \
	if [ $$status -eq 124 ] || [ $$status -eq 137 ]; then \
	  echo "place-block: stopped after $(PLACE_LIMIT) of run time, no unit path report" >&2; \
	elif [ $$status -ne 0 ]; then \
	  echo "place-block: failed, see the messages above" >&2; \
	fi; \
	exit $$status

place-block-run:
	rm -f $(BLOCK_REPORT)
	$(BLOCK_FLOW) 3_3_place_gp
	test -f $(BLOCK_RESULT)/3_3_place_gp.odb || { echo "place-block: no placement" >&2; exit 1; }
	LIB_FILES="$(call BLOCK_VAR,LIB_FILES)" DONT_USE_CELLS="$(call BLOCK_VAR,DONT_USE_CELLS)" \
	  PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 PLACED_ODB=$(BLOCK_RESULT)/3_3_place_gp.odb \
	  PLACED_SDC=$(BLOCK_RESULT)/2_floorplan.sdc REPORT=$(BLOCK_REPORT) \
	  openroad -exit -no_init unit_paths.tcl
	grep -q "^Worst slack per unit pair" $(BLOCK_REPORT) || \
	  { echo "place-block: unit path report incomplete" >&2; exit 1; }

# Layout of every unit of every block at the layout sizes, then one report over all of
# them. Units are laid out one at a time by default, because detailed routing of the
# largest takes 15 to 19 GB. PNR_JOBS=n lays out n at once, each on NUM_CORES threads.
PNR_JOBS ?= 1
PNR_REPORT = python3 $(ROOT)/scripts/pnr_report.py
PNR_BLOCK_T2T = --block amb_t2t $(UNIT_WORK) $(UNITS)
PNR_BLOCK_RG = --block amb_rg $(RG_UNIT_WORK) $(RG_UNITS) $(RG_REUSED_PNR)
PNR_BLOCK_OE = --block amb_oe $(OE_UNIT_WORK) $(OE_REPORT_UNITS)
PNR_UNITS = $(UNITS) $(RG_UNITS) $(RG_REUSED_TARGETS) $(OE_UNITS)

# make -k goes on to the next unit when one fails, and the report runs whatever happened,
# so every unit is tried and reported. The target fails if either step did.
LAYOUT_AND_REPORT = status=0; \
  $(MAKE) -k -j$(PNR_JOBS) $(1) || status=1; \
  $(PNR_REPORT) $(2) || status=1; \
  exit $$status

# A final report older than its hook is made again with the rest of the layout kept,
# so that every report has the hook's lines
REFRESH_REPORT = if [ ! $(1)/reports/asap7/$(2)/base/6_finish_corners.rpt -nt \
  $(ROOT)/scripts/pnr_corners.tcl ]; then rm -f $(1)/logs/asap7/$(2)/base/6_report.log; fi

.PHONY: pnr-t2t

pnr:
	$(call LAYOUT_AND_REPORT,$(PNR_UNITS),$(PNR_BLOCK_T2T) $(PNR_BLOCK_RG) $(PNR_BLOCK_OE))

pnr-t2t:
	$(call LAYOUT_AND_REPORT,units,$(PNR_BLOCK_T2T))

units: $(UNITS)

$(UNITS):
	$(call REFRESH_REPORT,$(UNIT_WORK),$@)
	$(ORFS) WORK_HOME=$(UNIT_WORK) DESIGN_NAME=$@ DESIGN_NICKNAME=$@ \
	  VERILOG_TOP_PARAMS="$(PARAMS_$@)" finish

clean:
	rm -rf $(ROOT)/build/syn

# Risk gate layout sizes. The gate's sizes are localparams of amb_rg_defs.vh, not top-level
# parameters, so the flow reads a copy of that file with 256 instruments and 8 sessions,
# placed ahead of rtl/include. Everything else is as shipped. The session count is cut as
# well because the session table, the TCP sequence state and the token buckets are flops
# for every session.
RG_INSTR_AW_PNR = 8
RG_SESSION_AW_PNR = 3
RG_SIZES_DIR = $(ROOT)/build/syn/rg_sizes
RG_SIZES = $(RG_SIZES_DIR)/amb_rg_defs.vh
RG_SIZE_LINES = AMB_RG_INSTR_AW=$(RG_INSTR_AW_PNR) \
  AMB_RG_INSTRUMENTS=$(shell echo $$((1 << $(RG_INSTR_AW_PNR)))) \
  AMB_RG_SESSION_AW=$(RG_SESSION_AW_PNR) \
  AMB_RG_SESSIONS=$(shell echo $$((1 << $(RG_SESSION_AW_PNR))))
RG_LAYOUT_ORFS = $(ORFS) VERILOG_FILES="$(RG_FILES)" \
  VERILOG_INCLUDE_DIRS="$(RG_SIZES_DIR) $(ROOT)/rtl/include"

# Every size line must be replaced exactly once, or the copy would silently keep a full size
$(RG_SIZES): $(ROOT)/rtl/include/amb_rg_defs.vh Makefile
	mkdir -p $(RG_SIZES_DIR)
	cp $< $@.tmp
	for line in $(RG_SIZE_LINES); do \
	  name=$${line%%=*}; value=$${line#*=}; \
	  test $$(grep -c "^localparam integer $$name = [0-9]*;" $@.tmp) -eq 1 || \
	    { echo "rg sizes: no single $$name line in $<" >&2; exit 1; }; \
	  sed -i "s/^localparam integer $$name = [0-9]*;/localparam integer $$name = $$value;/" \
	    $@.tmp; \
	done
	mv $@.tmp $@

rg-sizes: $(RG_SIZES)

# The gate's own units, and the reused Amber-T2T units, which get gate budgets as well
RG_UNITS = amb_rg_delay amb_rg_parser amb_rg_extract amb_rg_state amb_rg_check \
  amb_rg_verdict amb_rg_regs
RG_REUSED = amb_rx_mac amb_instr_lookup amb_price_scale
RG_BUDGET_UNITS = $(RG_UNITS) $(RG_REUSED)

# Reused units whose gate budget is tighter than their Amber-T2T one at some port, laid
# out again with the sizes the gate gives them (see rg_reuse_budgets.txt). Their targets
# are rg-<unit>, because the unit names are Amber-T2T's own targets.
RG_REUSED_PNR = amb_rx_mac amb_instr_lookup amb_price_scale
PARAMS_RG_amb_rx_mac =
PARAMS_RG_amb_instr_lookup = INSTR_AW $(RG_INSTR_AW_PNR)
PARAMS_RG_amb_price_scale = FEED_AW $(RG_SESSION_AW_PNR)
RG_REUSED_TARGETS = $(addprefix rg-,$(RG_REUSED_PNR))
RG_UNIT_WORK = $(ROOT)/build/syn/rg_units
RG_HIER_WORK = $(ROOT)/build/syn/rg_hier
RG_HIER_RESULT = $(RG_HIER_WORK)/results/asap7/amb_rg_hier/base
RG_REDUCED_WORK = $(ROOT)/build/syn/rg_reduced
RG_REDUCED_RESULT = $(RG_REDUCED_WORK)/results/asap7/amb_rg_reduced/base

.PHONY: rg-sizes synth-rg-reduced budgets-rg rg-reuse pnr-rg rg-units $(RG_UNITS) \
  place-block-rg place-block-rg-run

# Whole gate at the layout sizes, flat, for the gate-level checks and place-block-rg
synth-rg-reduced: $(RG_SIZES)
	$(RG_LAYOUT_ORFS) WORK_HOME=$(RG_REDUCED_WORK) DESIGN_NAME=amb_rg \
	  DESIGN_NICKNAME=amb_rg_reduced SDC_FILE=$(ROOT)/syn/constraints_rg.sdc synth

# Unit boundary budgets of the gate, made like Amber-T2T's from its own hierarchical
# netlist. The gate's units are wired to nets of other names, so budgets.tcl follows each
# port to its net through the instances in amb_rg.v.
budgets-rg: $(RG_SIZES)
	$(RG_LAYOUT_ORFS) WORK_HOME=$(RG_HIER_WORK) DESIGN_NAME=amb_rg DESIGN_NICKNAME=amb_rg_hier \
	  SDC_FILE=$(ROOT)/syn/constraints_rg.sdc SYNTH_HIERARCHICAL=1 \
	  SYNTH_MINIMUM_KEEP_SIZE=2000 synth
	LIB_FILES="$(call LIB_FILES_OF,$(RG_HIER_WORK))" RTL_DIR=$(ROOT)/rtl \
	  NETLIST=$(RG_HIER_RESULT)/1_2_yosys.v TOP_SDC=$(ROOT)/syn/constraints_rg.sdc \
	  BUDGETS_OUT=$(ROOT)/syn/rg_unit_budgets.sdc DESIGN_NAME=amb_rg \
	  BUDGET_UNITS="$(RG_BUDGET_UNITS)" TOP_RTL=$(ROOT)/rtl/amb_rg.v \
	  BUDGETS_TARGET="make -C syn budgets-rg" \
	  sta -exit -no_init budgets.tcl
	$(MAKE) rg-reuse

# Reused units, gate budget against Amber-T2T budget port by port
rg-reuse:
	cd $(ROOT) && python3 scripts/budget_compare.py syn/unit_budgets.sdc syn/rg_unit_budgets.sdc \
	  $(RG_REUSED) --labels Amber-T2T gate > syn/rg_reuse_budgets.txt.tmp
	mv $(ROOT)/syn/rg_reuse_budgets.txt.tmp $(ROOT)/syn/rg_reuse_budgets.txt
	cat $(ROOT)/syn/rg_reuse_budgets.txt

# Layout of every gate unit at the layout sizes, then the figures of each. The RAM tiles
# are placed in rows, as for Amber-T2T's state and rule units.
pnr-rg:
	$(call LAYOUT_AND_REPORT,rg-units,$(PNR_BLOCK_RG))

rg-units: $(RG_UNITS) $(RG_REUSED_TARGETS)

$(RG_UNITS): $(RG_SIZES)
	$(call REFRESH_REPORT,$(RG_UNIT_WORK),$@)
	$(RG_LAYOUT_ORFS) WORK_HOME=$(RG_UNIT_WORK) DESIGN_NAME=$@ DESIGN_NICKNAME=$@ \
	  AMB_BUDGETS=$(ROOT)/syn/rg_unit_budgets.sdc \
	  MACRO_PLACEMENT_TCL=$(ROOT)/syn/macro_rows.tcl finish

.PHONY: $(RG_REUSED_TARGETS)

$(RG_REUSED_TARGETS): rg-%: $(RG_SIZES)
	$(call REFRESH_REPORT,$(RG_UNIT_WORK),$*)
	$(RG_LAYOUT_ORFS) WORK_HOME=$(RG_UNIT_WORK) DESIGN_NAME=$* DESIGN_NICKNAME=$* \
	  VERILOG_TOP_PARAMS="$(PARAMS_RG_$*)" AMB_BUDGETS=$(ROOT)/syn/rg_unit_budgets.sdc \
	  MACRO_PLACEMENT_TCL=$(ROOT)/syn/macro_rows.tcl finish

# Whole gate at the layout sizes through global placement, then the worst setup paths
# between its units, with the same settings and time limit as place-block
RG_BLOCK_FLOW = $(RG_LAYOUT_ORFS) WORK_HOME=$(RG_REDUCED_WORK) DESIGN_NAME=amb_rg \
  DESIGN_NICKNAME=amb_rg_reduced SDC_FILE=$(ROOT)/syn/constraints_rg.sdc \
  MACRO_PLACEMENT_TCL=$(ROOT)/syn/macro_rows.tcl SETUP_SLACK_MARGIN=-1000000 \
  GPL_TIMING_DRIVEN=0 GPL_ROUTABILITY_DRIVEN=0
RG_BLOCK_VAR = $$($(RG_BLOCK_FLOW) print-$(1) | sed -n 's/^$(1): //p')
RG_BLOCK_REPORT = $(RG_REDUCED_WORK)/reports/asap7/amb_rg_reduced/base/3_3_unit_paths.rpt

place-block-rg:
	@nice timeout -k 1m $(PLACE_LIMIT) $(MAKE) place-block-rg-run; status=$$?; \
	if [ $$status -eq 124 ] || [ $$status -eq 137 ]; then \
	  echo "place-block-rg: stopped after $(PLACE_LIMIT) of run time, no unit path report" >&2; \
	elif [ $$status -ne 0 ]; then \
	  echo "place-block-rg: failed, see the messages above" >&2; \
	fi; \
	exit $$status

place-block-rg-run: $(RG_SIZES)
	rm -f $(RG_BLOCK_REPORT)
	$(RG_BLOCK_FLOW) 3_3_place_gp
	test -f $(RG_REDUCED_RESULT)/3_3_place_gp.odb || \
	  { echo "place-block-rg: no placement" >&2; exit 1; }
	LIB_FILES="$(call RG_BLOCK_VAR,LIB_FILES)" \
	  DONT_USE_CELLS="$(call RG_BLOCK_VAR,DONT_USE_CELLS)" \
	  PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 PLACED_ODB=$(RG_REDUCED_RESULT)/3_3_place_gp.odb \
	  PLACED_SDC=$(RG_REDUCED_RESULT)/2_floorplan.sdc REPORT=$(RG_BLOCK_REPORT) \
	  openroad -exit -no_init unit_paths.tcl
	grep -q "^Worst slack per unit pair" $(RG_BLOCK_REPORT) || \
	  { echo "place-block-rg: unit path report incomplete" >&2; exit 1; }

# The order-entry engine's layout
include oe.mk
