# dovetail-fir: lint, test, elab, coverage, formal and mutants of every block, and their layout.
# See README.md. `make <target> BLOCK=<name>` restricts a target to one block, or to the shared
# cells with BLOCK=common.
SHELL        := /bin/bash
.SHELLFLAGS  := -eu -o pipefail -c
PYTHON       ?= build/venv/bin/python
BUILD        := build
JOBS         ?= $(shell nproc)
export TMPDIR := /tmp

# Every block of the repository, in landing order.
BLOCKS_ALL   := fir ogc cic bq lat hbd
BLOCK        ?=
ifneq ($(filter-out common $(BLOCKS_ALL),$(BLOCK)),)
$(error BLOCK=$(BLOCK) is not one of: common $(BLOCKS_ALL))
endif
BLOCKS       := $(if $(BLOCK),$(filter-out common,$(BLOCK)),$(BLOCKS_ALL))
WITH_COMMON  := $(if $(BLOCK),$(filter common,$(BLOCK)),common)

# Each block's settings: <b>_TOP, <b>_LINT_SETS, <b>_ELAB_SETS, <b>_SIGNOFF (the sign-off
# checks it has) and, for coverage, <b>_COVER_TEST.
include rtl/common/common.mk
include $(foreach b,$(BLOCKS_ALL),rtl/$(b)/$(b).mk)
# The blocks of BLOCKS that have sign-off check $(1).
signoff = $(foreach b,$(BLOCKS),$(if $(filter $(1),$($(b)_SIGNOFF)),$(b)))

.PHONY: all lint lint-common test elab coverage formal mutants clean
all: lint test elab coverage formal mutants

# Mutation checks (make mutants: deliberate one-line RTL faults on copies of the tree) and the
# layout and gate-level targets of each block, from the block's own folders.
include $(wildcard tests/*/mutants/mutants.mk)
include $(wildcard flow/*/pnr.mk)
include $(wildcard tests/*/gate/gate.mk)

# ------------------------------------------------------------------------------------- lint
# Verilator -Wall and slang (warnings are errors) at every lint set of a block, with its
# checkers, then Verible's format check of its sources.
LINT_COMMON_VLT := $(wildcard rtl/common/common_lint.vlt)
VERIBLE_CHECK = for f in $(1); do \
	  verible-verilog-format --verify --indentation_spaces 2 $$f > /dev/null \
	    || { echo "lint: $$f is not in Verible format"; exit 1; }; \
	done

lint: $(if $(WITH_COMMON),lint-common) $(addprefix lint-,$(BLOCKS))

lint-common:
	@for cell in $(common_LINT_TOPS); do \
	  name=$${cell%%:*}; top=$${cell#*:}; \
	  echo "lint common: verilator -Wall ($$name)"; \
	  verilator --quiet --lint-only -Wall -Irtl/common $(LINT_COMMON_VLT) rtl/common/$$top.v \
	    -f rtl/common/checkers/common_checkers.f --top-module $$top; \
	  echo "lint common: slang ($$name)"; \
	  slang -q -Werror -I rtl/common $(wildcard rtl/common/*.v) -f rtl/common/checkers/common_checkers.f --top $$top; \
	done
	@echo "lint common: verible format check"
	@$(call VERIBLE_CHECK,$(wildcard rtl/common/*.v rtl/common/checkers/*.sv))

lint-%:
	@for set in $($*_LINT_SETS); do \
	  name=$${set%%:*}; over=$${set#*:}; \
	  gv=""; gs=""; for kv in $${over//,/ }; do gv="$$gv -G$$kv"; gs="$$gs -G $$kv"; done; \
	  echo "lint $*: verilator -Wall ($$name)"; \
	  verilator --quiet --lint-only -Wall -Irtl/$* -Irtl/common $$gv $(LINT_COMMON_VLT) rtl/$*/$*_lint.vlt \
	    -f rtl/$*/$*_rtl.f -f rtl/$*/checkers/$*_checkers.f --top-module $($*_TOP); \
	  echo "lint $*: slang ($$name)"; \
	  slang -q -Werror -I rtl/$* -I rtl/common $$gs -f rtl/$*/$*_rtl.f -f rtl/$*/checkers/$*_checkers.f \
	    --top $($*_TOP); \
	done
	@echo "lint $*: verible format check"
	@$(call VERIBLE_CHECK,$(wildcard rtl/$*/*.v rtl/$*/checkers/*.sv))

# ------------------------------------------------------------------------------------- test
# The whole suite once, in parallel: every simulation with assertions, the bound checkers,
# random initial state and line and branch coverage (read afterwards by make coverage), all
# under $(BUILD). The blocks' test files share names (test_top.py), so pytest imports them by path.
TEST_DIRS := $(wildcard $(if $(WITH_COMMON),tests/common) $(addprefix tests/,$(BLOCKS)))

test:
	rm -rf $(addprefix $(BUILD)/sim/,$(if $(WITH_COMMON),common) $(BLOCKS)) $(BUILD)/test
	mkdir -p $(BUILD)/test
	DSP_BUILD_DIR=$(BUILD) $(PYTHON) -m pytest -q -p no:cacheprovider --import-mode=importlib \
	  -n $(JOBS) --junitxml=$(BUILD)/test/pytest.xml \
	  $(foreach d,$(TEST_DIRS),--ignore=$(d)/gate) $(TEST_DIRS)

# ------------------------------------------------------------------------------------- elab
# Yosys reads a block's synthesis sources at each elab set and fails on any latch,
# combinational loop, undriven or multiply driven net.
elab: $(addprefix elab-,$(BLOCKS))

elab-%:
	@mkdir -p $(BUILD)/elab
	@srcs=$$(grep -v '^//' rtl/$*/$*_rtl.f | grep '\.v$$' | tr '\n' ' '); \
	for set in $($*_ELAB_SETS); do \
	  name=$${set%%:*}; over=$${set#*:}; \
	  cp=""; for kv in $${over//,/ }; do cp="$$cp -set $${kv%%=*} $${kv#*=}"; done; \
	  [ -z "$$cp" ] || cp="chparam $$cp $($*_TOP);"; \
	  echo "elab $*: yosys ($$name)"; \
	  yosys -q -l $(BUILD)/elab/$*_$$name.log -p "read_verilog -Irtl/$* -Irtl/common $$srcs; $$cp \
	    hierarchy -check -top $($*_TOP); proc; flatten; opt_clean; check -assert; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"; \
	done

# --------------------------------------------------------------------------------- coverage
# Reads the coverage data and the pytest report that make test left; fails when they are
# missing or older than the sources, below 90 % of a unit's lines or branches, on an
# exclusion without a reason, or when the top-level cover-point checks did not run and pass.
COVERAGE_UNITS := $(if $(WITH_COMMON),common) $(call signoff,coverage)

coverage:
	@[ -n "$(strip $(COVERAGE_UNITS))" ] || { echo "coverage: no block selected has coverage"; exit 1; }
	$(PYTHON) tests/lib/coverage_check.py --junit $(BUILD)/test/pytest.xml --sim $(BUILD)/sim \
	  --out $(BUILD)/cov $(foreach u,$(COVERAGE_UNITS),--unit $(u):$($(u)_COVER_TEST))

# ----------------------------------------------------------------------------------- formal
# Every task of every .sby of the selected blocks (and the shared cells) runs into
# build/formal/<file>_<task>/; anything but PASS (failed, UNKNOWN, error, time-out) fails.
FORMAL_SBY     := $(sort $(wildcard $(addsuffix /*.sby,$(if $(WITH_COMMON),formal/common) \
                    $(addprefix formal/,$(call signoff,formal)))))
FORMAL_OUT     := $(BUILD)/formal
FORMAL_TIMEOUT ?= 600

formal:
	@rm -rf $(FORMAL_OUT); mkdir -p $(FORMAL_OUT); \
	summary=$(FORMAL_OUT)/summary.txt; : > $$summary; \
	[ -n "$(FORMAL_SBY)" ] || { echo "formal: no .sby file selected"; exit 1; }; \
	fail=0; total_start=$$(date +%s); \
	for sby_file in $(FORMAL_SBY); do \
	  dir=$$(dirname $$sby_file); job=$$(basename $$sby_file .sby); \
	  tasks=$$(cd $$dir && sby --dumptasks $$job.sby) || { echo "formal: $$job: cannot list its tasks"; fail=1; continue; }; \
	  [ -n "$$tasks" ] || { echo "formal: $$job: no task"; fail=1; continue; }; \
	  for task in $$tasks; do \
	    name=$${job}_$$task; work=$(CURDIR)/$(FORMAL_OUT)/$$name; \
	    start=$$(date +%s); rc=0; \
	    ( cd $$dir && timeout $(FORMAL_TIMEOUT) sby -f -d $$work $$job.sby $$task ) \
	      > $(FORMAL_OUT)/$$name.log 2>&1 || rc=$$?; \
	    status=ERROR; [ -s $$work/status ] && status=$$(cut -d' ' -f1 $$work/status); \
	    [ $$rc -eq 124 ] && status=TIMEOUT; \
	    [ $$rc -eq 0 ] || [ $$status != PASS ] || status=ERROR; \
	    line="$$name $$status $$(( $$(date +%s) - start ))s"; \
	    echo "formal: $$line"; echo "$$line" >> $$summary; \
	    [ $$status = PASS ] || { fail=1; echo "formal: $$name did not pass, see $(FORMAL_OUT)/$$name.log"; }; \
	  done; \
	done; \
	echo "formal: total $$(( $$(date +%s) - total_start ))s" | tee -a $$summary; \
	[ $$fail -eq 0 ] || { echo "formal: FAILED"; exit 1; }; \
	echo "formal: every proof passed"

# ---------------------------------------------------------------------------------- mutants
MUTANT_BLOCKS := $(call signoff,mutants)
mutants: $(addprefix mutants-,$(MUTANT_BLOCKS))
	@[ -n "$(strip $(MUTANT_BLOCKS))" ] || { echo "mutants: no block selected has mutants"; exit 1; }

# ------------------------------------------------------------------------------ pnr, gate-sim
# Outside the per-landing CI (needs FLOW_HOME): each block's layout with its sign-off checks,
# then the gate-level checks of its netlist (flow/<b>/pnr.mk, tests/<b>/gate/gate.mk).
.PHONY: pnr gate-sim
PNR_BLOCKS := $(call signoff,pnr)
pnr: $(addprefix pnr-,$(PNR_BLOCKS))
	@[ -n "$(strip $(PNR_BLOCKS))" ] || { echo "pnr: no block selected has a layout set-up"; exit 1; }
gate-sim: $(addprefix gate-sim-,$(PNR_BLOCKS))

# ------------------------------------------------------------------------------- floorplan
# Outside the per-landing CI (needs FLOW_HOME): the stock flow synthesises each flow set of a
# block (<b>_FLOW_SETS) and floorplans it on ASAP7 in build/flow/<b>/<set>, then
# flow/common/floorplan_check.tcl fails on negative setup slack at the slow corner.
.PHONY: floorplan
FLOORPLAN_BLOCKS := $(foreach b,$(BLOCKS),$(if $($(b)_FLOW_SETS),$(b)))
floorplan: $(addprefix floorplan-,$(FLOORPLAN_BLOCKS))
	@[ -n "$(strip $(FLOORPLAN_BLOCKS))" ] || { echo "floorplan: no block selected has flow sets"; exit 1; }

floorplan-%:
	@for set in $($*_FLOW_SETS); do \
	  name=$${set%%:*}; over=$${set#*:}; params=$${over//[,=]/ }; \
	  dir=$(CURDIR)/$(BUILD)/flow/$*/$$name; rm -rf $$dir; mkdir -p $$dir; \
	  cp --parents rtl/common/*.v rtl/$*/*.v rtl/$*/*.vh rtl/$*/$*_rtl.f flow/$*/* flow/common/* $$dir; \
	  flow="$(MAKE) -C $$dir -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$$dir/flow/$*/config.mk \
	    NUM_CORES=$(JOBS) VERILOG_TOP_PARAMS=\"$$params\""; \
	  echo "floorplan $*: $$name ($${params:-defaults}), log in $$dir/flow.log"; \
	  eval $$flow floorplan > $$dir/flow.log 2>&1 || { echo "floorplan $*: $$name: the flow failed"; exit 1; }; \
	  eval $$flow RUN_SCRIPT=$$dir/flow/common/floorplan_check.tcl RUN_LOG_NAME_STEM=2_floorplan_check run \
	    >> $$dir/flow.log 2>&1 || { echo "floorplan $*: $$name: the check failed to run"; exit 1; }; \
	  log=$$(ls $$dir/logs/asap7/*/base/2_floorplan_check.log); grep -E '^(floorplan check:|Design area)' $$log; \
	  grep -qx 'floorplan check: PASS' $$log || { echo "floorplan $*: $$name: negative setup slack"; exit 1; }; \
	done

clean:
	rm -rf $(BUILD)/sim $(BUILD)/test $(BUILD)/elab $(BUILD)/pnr $(BUILD)/gate $(BUILD)/mutants \
	  $(BUILD)/formal $(BUILD)/cov $(BUILD)/flow
