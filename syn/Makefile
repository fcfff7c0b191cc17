# Synthesis and layout through the OpenROAD flow scripts
FLOW_HOME ?= /opt/orfs/flow
ROOT := $(abspath ..)
export TMPDIR := /tmp
NUM_CORES ?= 2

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

.PHONY: synth sta synth-rg sta-rg synth-reduced budgets place-block place-block-run pnr units $(UNITS) clean

# Full size, timed before placement
synth:
	$(ORFS) WORK_HOME=$(ROOT)/build/syn/full synth synth-report
	$(MAKE) sta

# Data-path timing of the synthesized netlist, see sta_synth.tcl
sta:
	mkdir -p $(ROOT)/build/sta
	LIB_FILES="$(call LIB_FILES_OF,$(ROOT)/build/syn/full)" \
	  PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 SYNTH_RESULT=$(SYNTH_RESULT) \
	  openroad -exit -no_init sta_synth.tcl | tee $(ROOT)/build/sta/synth.log
	grep -q "^worst slack max" $(ROOT)/build/sta/synth.log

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
	LIB_FILES="$(call LIB_FILES_OF,$(RG_WORK))" \
	  PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 SYNTH_RESULT=$(RG_RESULT) \
	  STA_UNITS="$(RG_STA_UNITS)" \
	  openroad -exit -no_init sta_synth.tcl | tee $(ROOT)/build/sta/synth_rg.log
	grep -q "^worst slack max" $(ROOT)/build/sta/synth_rg.log
	test "$$(grep -c '^unit u_.*:$$' $(ROOT)/build/sta/synth_rg.log)" = $(words $(RG_STA_UNITS))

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

# Layout of every unit at the layout sizes, then the figures of each
pnr: units
	python3 $(ROOT)/scripts/pnr_report.py $(UNIT_WORK) $(UNITS)

units: $(UNITS)

$(UNITS):
	$(ORFS) WORK_HOME=$(UNIT_WORK) DESIGN_NAME=$@ DESIGN_NICKNAME=$@ \
	  VERILOG_TOP_PARAMS="$(PARAMS_$@)" finish

clean:
	rm -rf $(ROOT)/build/syn
