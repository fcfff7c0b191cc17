# Synthesis and layout through the OpenROAD flow scripts
FLOW_HOME ?= /opt/orfs/flow
ROOT := $(abspath ..)
export TMPDIR := /tmp

ORFS = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(ROOT)/syn/config.mk

# Reduced sizes for place and route
PNR_PARAMS = FEED_AW 3 INSTR_AW 8 TMPL_AW 4

.PHONY: synth pnr clean

synth:
	$(ORFS) WORK_HOME=$(ROOT)/build/syn/full synth synth-report
	@grep -E "tns|wns|worst slack" \
	  $(ROOT)/build/syn/full/logs/asap7/amb_t2t/base/1_2_yosys_metrics.log || true

pnr:
	$(ORFS) WORK_HOME=$(ROOT)/build/syn/pnr DESIGN_NICKNAME=amb_t2t_reduced \
	  VERILOG_TOP_PARAMS="$(PNR_PARAMS)" finish

clean:
	rm -rf $(ROOT)/build/syn
