# Order-entry engine layout, unit by unit like the risk gate (included by the Makefile)

# Layout sizes. The flow reads a copy of amb_oe_defs.vh placed ahead of rtl/include, in
# which each NAME=VALUE of OE_SIZE_LINES replaces the value of that localparam. The
# connection unit holds TCP state for every connection and the accept unit holds flops
# for every descriptor, so both are cut, to 4 connections and 128 descriptors. The
# buffers shrink with them to 1,024 rows each and the receive segments to 64, which keeps
# 256 rows (2 KiB, more than one MSS) and 32 descriptors in each connection's reset region.
OE_CONN_W_PNR = 2
OE_TXB_AW_PNR = 10
OE_MDESC_AW_PNR = 7
OE_RXB_AW_PNR = 10
OE_RSEG_AW_PNR = 6
oe_pow2 = $(shell echo $$((1 << $(1))))
oe_split = $(shell echo $$(($(1) - $(OE_CONN_W_PNR))))
OE_SIZE_LINES = AMB_OE_CONNS=$(call oe_pow2,$(OE_CONN_W_PNR)) AMB_OE_CONN_W=$(OE_CONN_W_PNR) \
  AMB_OE_TXB_ROWS=$(call oe_pow2,$(OE_TXB_AW_PNR)) AMB_OE_TXB_AW=$(OE_TXB_AW_PNR) \
  AMB_OE_MDESC=$(call oe_pow2,$(OE_MDESC_AW_PNR)) AMB_OE_MDESC_AW=$(OE_MDESC_AW_PNR) \
  AMB_OE_RXB_ROWS=$(call oe_pow2,$(OE_RXB_AW_PNR)) AMB_OE_RXB_AW=$(OE_RXB_AW_PNR) \
  AMB_OE_RSEG=$(call oe_pow2,$(OE_RSEG_AW_PNR)) AMB_OE_RSEG_AW=$(OE_RSEG_AW_PNR) \
  AMB_OE_TXB_LOG2_RESET=$(call oe_split,$(OE_TXB_AW_PNR)) \
  AMB_OE_MDESC_LOG2_RESET=$(call oe_split,$(OE_MDESC_AW_PNR)) \
  AMB_OE_RXB_LOG2_RESET=$(call oe_split,$(OE_RXB_AW_PNR)) \
  AMB_OE_RSEG_LOG2_RESET=$(call oe_split,$(OE_RSEG_AW_PNR))
OE_SIZES_DIR = $(ROOT)/build/syn/oe_sizes
OE_SIZES = $(OE_SIZES_DIR)/amb_oe_defs.vh
OE_LAYOUT_ORFS = $(ORFS) VERILOG_FILES="$(OE_FILES)" \
  VERILOG_INCLUDE_DIRS="$(OE_SIZES_DIR) $(ROOT)/rtl/include"

# Every size line must be replaced exactly once, or the copy would silently keep a full
# size. A value is a plain number, and a sized literal such as 4'd9 keeps its prefix.
$(OE_SIZES): $(ROOT)/rtl/include/amb_oe_defs.vh oe.mk
	mkdir -p $(OE_SIZES_DIR)
	cp $< $@.tmp
	for line in $(OE_SIZE_LINES); do \
	  name=$${line%%=*}; value=$${line#*=}; \
	  pattern="^\(localparam [^ ]* $$name = \([0-9]*'d\)\{0,1\}\)[0-9]*;$$"; \
	  test $$(grep -c "$$pattern" $@.tmp) -eq 1 || \
	    { echo "oe sizes: no single $$name line in $<" >&2; exit 1; }; \
	  sed -i "s/$$pattern/\1$$value;/" $@.tmp; \
	done
	mv $@.tmp $@

oe-sizes: $(OE_SIZES)

# The engine's own units, one per instance of amb_oe.v, and the receive MAC it reuses
OE_ENGINE_UNITS = amb_oe_parser amb_oe_receive amb_oe_deliver amb_oe_accept amb_oe_conn \
  amb_oe_sched amb_oe_tx amb_oe_regs
OE_REUSED = amb_rx_mac
OE_BUDGET_UNITS = $(OE_ENGINE_UNITS) $(OE_REUSED)

# Reused units whose engine budget is tighter than their Amber-T2T one at some port (see
# oe_reuse_budgets.txt), laid out again against the engine's budgets as oe-<unit>
OE_REUSED_PNR = amb_rx_mac
OE_REUSED_TARGETS = $(addprefix oe-,$(OE_REUSED_PNR))

# Make targets of every engine layout, and the folders pnr_report.py reads
OE_UNITS = $(OE_ENGINE_UNITS) $(OE_REUSED_TARGETS)
OE_REPORT_UNITS = $(OE_ENGINE_UNITS) $(OE_REUSED_PNR)
OE_UNIT_WORK = $(ROOT)/build/syn/oe_units
OE_HIER_WORK = $(ROOT)/build/syn/oe_hier
OE_HIER_RESULT = $(OE_HIER_WORK)/results/asap7/amb_oe_hier/base
OE_REDUCED_WORK = $(ROOT)/build/syn/oe_reduced

.PHONY: oe-sizes synth-oe-reduced budgets-oe oe-reuse pnr-oe oe-units $(OE_ENGINE_UNITS) \
  $(OE_REUSED_TARGETS)

# Whole engine at the layout sizes, flat, for the gate-level checks
synth-oe-reduced: $(OE_SIZES)
	$(OE_LAYOUT_ORFS) WORK_HOME=$(OE_REDUCED_WORK) DESIGN_NAME=amb_oe \
	  DESIGN_NICKNAME=amb_oe_reduced SDC_FILE=$(ROOT)/syn/constraints_oe.sdc synth

# Unit boundary budgets of the engine, made like the gate's from its own hierarchical
# netlist. The units are wired to nets of other names, so budgets.tcl follows each port
# to its net through the instances in amb_oe.v.
budgets-oe: $(OE_SIZES)
	$(OE_LAYOUT_ORFS) WORK_HOME=$(OE_HIER_WORK) DESIGN_NAME=amb_oe DESIGN_NICKNAME=amb_oe_hier \
	  SDC_FILE=$(ROOT)/syn/constraints_oe.sdc SYNTH_HIERARCHICAL=1 \
	  SYNTH_MINIMUM_KEEP_SIZE=2000 synth
	LIB_FILES="$(call LIB_FILES_OF,$(OE_HIER_WORK))" RTL_DIR=$(ROOT)/rtl \
	  NETLIST=$(OE_HIER_RESULT)/1_2_yosys.v TOP_SDC=$(ROOT)/syn/constraints_oe.sdc \
	  BUDGETS_OUT=$(ROOT)/syn/oe_unit_budgets.sdc DESIGN_NAME=amb_oe \
	  BUDGET_UNITS="$(OE_BUDGET_UNITS)" TOP_RTL=$(ROOT)/rtl/amb_oe.v \
	  BUDGETS_TARGET="make -C syn budgets-oe" \
	  sta -exit -no_init budgets.tcl
	$(MAKE) oe-reuse

# Reused units, engine budget against Amber-T2T budget port by port
oe-reuse:
	cd $(ROOT) && python3 scripts/budget_compare.py syn/unit_budgets.sdc \
	  syn/oe_unit_budgets.sdc $(OE_REUSED) --labels Amber-T2T engine \
	  --target "make -C syn oe-reuse" > syn/oe_reuse_budgets.txt.tmp
	mv $(ROOT)/syn/oe_reuse_budgets.txt.tmp $(ROOT)/syn/oe_reuse_budgets.txt
	cat $(ROOT)/syn/oe_reuse_budgets.txt

# Layout of every engine unit, then the figures of each. RAM tiles are placed in rows.
pnr-oe:
	$(call LAYOUT_AND_REPORT,oe-units,$(PNR_BLOCK_OE))

oe-units: $(OE_UNITS)

$(OE_ENGINE_UNITS): $(OE_SIZES)
	$(call REFRESH_REPORT,$(OE_UNIT_WORK),$@)
	$(OE_LAYOUT_ORFS) WORK_HOME=$(OE_UNIT_WORK) DESIGN_NAME=$@ DESIGN_NICKNAME=$@ \
	  AMB_BUDGETS=$(ROOT)/syn/oe_unit_budgets.sdc \
	  MACRO_PLACEMENT_TCL=$(ROOT)/syn/macro_rows.tcl finish

$(OE_REUSED_TARGETS): oe-%: $(OE_SIZES)
	$(call REFRESH_REPORT,$(OE_UNIT_WORK),$*)
	$(OE_LAYOUT_ORFS) WORK_HOME=$(OE_UNIT_WORK) DESIGN_NAME=$* DESIGN_NICKNAME=$* \
	  AMB_BUDGETS=$(ROOT)/syn/oe_unit_budgets.sdc \
	  MACRO_PLACEMENT_TCL=$(ROOT)/syn/macro_rows.tcl finish
