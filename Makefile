# Amber-T2T build and test entry points

VENV := build/venv
PY := $(abspath $(VENV))/bin/python
export PATH := $(abspath $(VENV))/bin:$(PATH)
export TMPDIR ?= /tmp

RTL_TOP := rtl/amb_t2t.f
JOBS ?= $(shell nproc)
MUTANT_ARGS ?= run

.PHONY: all setup lint test elab mutants formal coverage synth pnr clean

all: lint elab test

setup: $(VENV)/.stamp

$(VENV)/.stamp: dv/requirements.txt
	/usr/bin/python3 -m venv $(VENV)
	$(VENV)/bin/pip install -q -r dv/requirements.txt
	touch $@

lint:
	sh scripts/lint.sh $(RTL_TOP)

elab:
	sh scripts/elab.sh $(RTL_TOP)

test: setup
	$(PY) -m pytest -q -p no:cacheprovider -rxX -n $(JOBS) --junitxml=build/test-results.xml dv/tests
	$(PY) scripts/summary.py build/test-results.xml

mutants: setup
	$(PY) scripts/mutants.py $(MUTANT_ARGS)

synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

formal: setup
	$(PY) dv/formal/run.py

coverage: setup
	rm -rf build/coverage
	AMB_COVERAGE=1 $(PY) -m pytest -q -p no:cacheprovider -n $(JOBS) dv/tests
	$(PY) scripts/coverage.py

clean:
	rm -rf build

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

# Deliberate test bugs in instrument state, each against its proof
.PHONY: formal-mutants

formal-mutants: setup
	$(PY) dv/formal/mutants.py
