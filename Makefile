# dovetail-fir: lint, test and elaboration of the FIR core, and its layout. See README.md.
SHELL        := /bin/bash
.SHELLFLAGS  := -eu -o pipefail -c
PYTHON       ?= build/venv/bin/python
RTL_F        := rtl/fir/fir_rtl.f
CHK_F        := rtl/fir/checkers/fir_checkers.f
RTL_SRCS     := $(shell cat $(RTL_F))
CHK_SRCS     := $(shell cat $(CHK_F))
LINT_WAIVERS := rtl/fir/fir_lint.vlt
BUILD        := build
export TMPDIR := /tmp

# Parameter sets (name:overrides) linted and elaborated: defaults, ragged pass, P = 1, one lane.
LINT_SETS    := defaults: n33_l4:N=33,L=4 n4_l4:N=4,L=4 n8_l1:N=8,L=1
ELAB_SETS    := defaults: n33_l4:N=33,L=4

.PHONY: all lint test elab clean
all: lint test elab coverage formal mutants

# Layout on ASAP7 and the gate-level checks of its netlist (make pnr): run outside the
# per-landing CI, need FLOW_HOME.
include flow/fir/pnr.mk
include tests/fir/gate/gate.mk

# Line and branch coverage of the RTL (make coverage), formal proofs of the control units
# (make formal) and the mutation check (make mutants: deliberate one-line RTL faults on copies
# of the tree).
include tests/fir/coverage/coverage.mk
include formal/fir/formal.mk
include tests/fir/mutants/mutants.mk

lint:
	@for set in $(LINT_SETS); do \
	  name=$${set%%:*}; over=$${set#*:}; \
	  gv=""; gs=""; for kv in $${over//,/ }; do gv="$$gv -G$$kv"; gs="$$gs -G $$kv"; done; \
	  echo "lint: verilator -Wall ($$name)"; \
	  verilator --quiet --lint-only -Wall -Irtl/fir $$gv $(LINT_WAIVERS) -f $(RTL_F) -f $(CHK_F) --top-module fir_top; \
	  echo "lint: slang ($$name)"; \
	  slang -q -Werror -I rtl/fir $$gs -f $(RTL_F) -f $(CHK_F) --top fir_top; \
	done
	@echo "lint: verible format check"
	@for f in $(RTL_SRCS) $(CHK_SRCS); do \
	  verible-verilog-format --verify --indentation_spaces 2 $$f > /dev/null \
	    || { echo "lint: $$f is not in Verible format"; exit 1; }; \
	done

test:
	$(PYTHON) -m pytest -q -p no:cacheprovider tests/fir --ignore=tests/fir/gate

elab:
	@mkdir -p $(BUILD)/elab
	@for set in $(ELAB_SETS); do \
	  name=$${set%%:*}; over=$${set#*:}; \
	  cp=""; for kv in $${over//,/ }; do cp="$$cp -set $${kv%%=*} $${kv#*=}"; done; \
	  [ -n "$$cp" ] && cp="chparam $$cp fir_top;"; \
	  echo "elab: yosys ($$name)"; \
	  yosys -q -l $(BUILD)/elab/$$name.log -p "read_verilog -Irtl/fir $(RTL_SRCS); $$cp \
	    hierarchy -check -top fir_top; proc; flatten; opt_clean; check -assert; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"; \
	done

clean:
	rm -rf $(BUILD)/sim $(BUILD)/elab $(BUILD)/pnr $(BUILD)/gate $(BUILD)/mutants $(BUILD)/formal $(BUILD)/cov
