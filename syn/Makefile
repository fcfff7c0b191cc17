# Synthesis and layout through the OpenROAD flow scripts
FLOW_HOME ?= /opt/orfs/flow
ROOT := $(abspath ..)
export TMPDIR := /tmp

ORFS = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(ROOT)/syn/config.mk

# Reduced sizes for place and route
PNR_PARAMS = FEED_AW 3 INSTR_AW 8 TMPL_AW 4

.PHONY: synth sta pnr clean

synth:
	$(ORFS) WORK_HOME=$(ROOT)/build/syn/full synth synth-report
	$(MAKE) sta

# Data-path timing of the synthesized netlist, see sta_synth.tcl
SYNTH_RESULT = $(ROOT)/build/syn/full/results/asap7/amb_t2t/base

sta:
	mkdir -p $(ROOT)/build/sta
	LIB_FILES="$$($(ORFS) WORK_HOME=$(ROOT)/build/syn/full print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 SYNTH_RESULT=$(SYNTH_RESULT) \
	  openroad -exit -no_init sta_synth.tcl | tee $(ROOT)/build/sta/synth.log
	grep -q "^worst slack max" $(ROOT)/build/sta/synth.log

pnr:
	$(ORFS) WORK_HOME=$(ROOT)/build/syn/pnr DESIGN_NICKNAME=amb_t2t_reduced \
	  VERILOG_TOP_PARAMS="$(PNR_PARAMS)" finish

clean:
	rm -rf $(ROOT)/build/syn
