# Gate-level checks of a release, included from the top Makefile: the synthesised netlist that the
# layout target leaves in build/pnr runs on Icarus with the platform's cell models from FLOW_HOME,
# from X through reset and through one top-level test. Fails if the netlist or the models are missing.
GATE_MK   := $(abspath $(lastword $(MAKEFILE_LIST)))
GATE_ROOT := $(abspath $(dir $(GATE_MK))/../../..)
PYTHON    ?= build/venv/bin/python

.PHONY: gate-sim-fir
gate-sim-fir:
	cd $(GATE_ROOT) && $(PYTHON) -m pytest -q -p no:cacheprovider tests/fir/gate
