# Formal proofs of the FIR core's control units with SymbiYosys: every task of every .sby
# file in formal/fir/ runs into build/formal/<file>_<task>/. The target fails unless every
# task ends PASS: a failed, undecided (UNKNOWN), erroring or timed-out proof is a failure.
# Included by the top Makefile; also runs alone: make -f formal/fir/formal.mk formal
FORMAL_DIR     := formal/fir
FORMAL_OUT     := build/formal
FORMAL_SBY     := $(sort $(wildcard $(FORMAL_DIR)/*.sby))
FORMAL_TIMEOUT ?= 600
export TMPDIR  := /tmp

.PHONY: formal formal-clean

formal:
	@rm -rf $(FORMAL_OUT); mkdir -p $(FORMAL_OUT); \
	summary=$(FORMAL_OUT)/summary.txt; : > $$summary; \
	[ -n "$(FORMAL_SBY)" ] || { echo "formal: no .sby file in $(FORMAL_DIR)"; exit 1; }; \
	fail=0; total_start=$$(date +%s); \
	for sby_file in $(FORMAL_SBY); do \
	  job=$$(basename $$sby_file .sby); \
	  tasks=$$(sby --dumptasks $$sby_file) || { echo "formal: $$job: cannot list its tasks"; fail=1; continue; }; \
	  [ -n "$$tasks" ] || { echo "formal: $$job: no task"; fail=1; continue; }; \
	  for task in $$tasks; do \
	    name=$${job}_$$task; work=$(CURDIR)/$(FORMAL_OUT)/$$name; \
	    start=$$(date +%s); rc=0; \
	    ( cd $(FORMAL_DIR) && timeout $(FORMAL_TIMEOUT) sby -f -d $$work $$job.sby $$task ) \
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

formal-clean:
	rm -rf $(FORMAL_OUT)
