# Amber-T2T build and test entry points

VENV := build/venv
PY := $(abspath $(VENV))/bin/python
export PATH := $(abspath $(VENV))/bin:$(PATH)
export TMPDIR ?= /tmp

RTL_TOP := rtl/amb_t2t.f
RG_TOP := rtl/amb_rg.f
OE_TOP := rtl/amb_oe.f
JOBS ?= $(shell nproc)
export JOBS
MUTANT_ARGS ?= run
PYTEST := $(PY) -m pytest -q -p no:cacheprovider -n $(JOBS)

# A test run with AMB_COVERAGE=1 leaves its coverage data and this stamp for make coverage
COVERAGE_DONE := build/coverage/complete

.PHONY: all setup lint test elab mutants formal coverage synth synth-rg synth-oe pnr clean

all: lint elab test

setup: $(VENV)/.stamp

$(VENV)/.stamp: dv/requirements.txt
	/usr/bin/python3 -m venv $(VENV)
	$(VENV)/bin/pip install -q -r dv/requirements.txt
	touch $@

lint:
	sh scripts/lint.sh $(RTL_TOP)
	sh scripts/lint.sh $(RG_TOP)
	sh scripts/lint.sh $(OE_TOP)

elab:
	sh scripts/elab.sh $(RTL_TOP)
	sh scripts/elab.sh $(RG_TOP)
	sh scripts/elab.sh $(OE_TOP)

test: setup
	rm -f build/test-results.xml
	if [ "$$AMB_COVERAGE" = 1 ]; then rm -rf build/coverage; fi
	$(PYTEST) -rxX --durations=25 --junitxml=build/test-results.xml dv/tests
	$(PY) scripts/summary.py build/test-results.xml
	if [ "$$AMB_COVERAGE" = 1 ]; then touch $(COVERAGE_DONE); fi

mutants: setup
	$(PY) scripts/mutants.py $(MUTANT_ARGS)

synth:
	$(MAKE) -C syn synth

synth-rg:
	$(MAKE) -C syn synth-rg

synth-oe:
	$(MAKE) -C syn synth-oe

pnr:
	$(MAKE) -C syn pnr

formal: setup
	$(PY) dv/formal/run.py

# The data of a finished test run is used when no RTL or test file changed since
coverage: setup
	if [ -f $(COVERAGE_DONE) ] && [ -z "$$(find rtl dv -type f -newer $(COVERAGE_DONE) \
	    ! -name '*.xml' ! -name '*.pyc' -print -quit)" ]; then \
	  echo "coverage: using the data of the last test run"; \
	else \
	  rm -rf build/coverage && AMB_COVERAGE=1 $(PYTEST) dv/tests && touch $(COVERAGE_DONE); \
	fi
	$(PY) scripts/coverage.py

clean:
	rm -rf build

# Murphi models of the order-entry engine's protocol, kept out of CI
MODELS := dv/murphi/oe_messages.m dv/murphi/oe_pipeline.m

.PHONY: model

model:
	sh scripts/murphi.sh $(MODELS)

# Gate-level checks of the whole block synthesized at the layout sizes, kept out of the
# test command. The netlist is made or brought up to date first.
GATE_NETLIST ?= build/syn/reduced/results/asap7/amb_t2t_reduced/base/1_2_yosys.v

.PHONY: gate gate-x gate-netlist

gate-netlist:
	$(MAKE) -C syn synth-reduced

gate: setup gate-netlist
	$(PY) dv/gate/run_gate.py smoke --netlist $(GATE_NETLIST)

gate-x: setup gate-netlist
	$(PY) dv/gate/run_gate.py x_check --netlist $(GATE_NETLIST)

# Deliberate test bugs of every proof: run.py's list, then those of instrument state
.PHONY: formal-mutants

formal-mutants: setup
	$(PY) dv/formal/run.py --mutants-only
	$(PY) dv/formal/mutants.py

# Gate-level checks of the risk gate synthesized at its layout sizes, also kept out of the
# test command
GATE_RG_NETLIST ?= build/syn/rg_reduced/results/asap7/amb_rg_reduced/base/1_2_yosys.v

.PHONY: gate-rg gate-rg-x gate-rg-netlist

gate-rg-netlist:
	$(MAKE) -C syn synth-rg-reduced

gate-rg: setup gate-rg-netlist
	$(PY) dv/gate/run_gate.py rg_smoke --netlist $(GATE_RG_NETLIST)

gate-rg-x: setup gate-rg-netlist
	$(PY) dv/gate/run_gate.py rg_x_check --netlist $(GATE_RG_NETLIST)

# Gate-level checks of the order-entry engine synthesized at its layout sizes, also kept out
# of the test command. The model reads the sizes copy that the netlist was synthesized from.
GATE_OE_NETLIST ?= build/syn/oe_reduced/results/asap7/amb_oe_reduced/base/1_2_yosys.v
GATE_OE_SIZES ?= build/syn/oe_sizes

.PHONY: gate-oe gate-oe-x gate-oe-netlist

gate-oe-netlist:
	$(MAKE) -C syn synth-oe-reduced

gate-oe: setup gate-oe-netlist
	$(PY) dv/gate/run_gate.py oe_smoke --netlist $(GATE_OE_NETLIST) --sizes $(GATE_OE_SIZES)

gate-oe-x: setup gate-oe-netlist
	$(PY) dv/gate/run_gate.py oe_x_check --netlist $(GATE_OE_NETLIST) --sizes $(GATE_OE_SIZES)
