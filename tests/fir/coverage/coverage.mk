# Coverage of the FIR core, included from the top Makefile. `coverage` runs the whole tests/fir
# suite with Verilator's line and branch coverage into build/cov, then fir_coverage.py merges the
# simulations' coverage.dat files and fails below 90 % of the RTL's lines or branches, or when the
# top-level cover-point checks did not run and pass.
COV_MK         := $(abspath $(lastword $(MAKEFILE_LIST)))
COV_ROOT       := $(abspath $(dir $(COV_MK))/../../..)
COV_DIR        := $(COV_ROOT)/build/cov
COV_PYTHON     ?= $(COV_ROOT)/build/venv/bin/python
COV_EXCLUSIONS := $(COV_ROOT)/tests/fir/coverage/exclusions.txt

.PHONY: coverage
coverage:
	rm -rf $(COV_DIR)
	mkdir -p $(COV_DIR)
	cd $(COV_ROOT) && FIR_COVERAGE=1 $(COV_PYTHON) -m pytest -q -p no:cacheprovider \
	  --junitxml=$(COV_DIR)/pytest.xml tests/fir --ignore=tests/fir/gate
	$(COV_PYTHON) $(COV_ROOT)/tests/fir/coverage/fir_coverage.py --build $(COV_DIR) \
	  --exclusions $(COV_EXCLUSIONS)
