# Layout of the FIR core on ASAP7, included from the top Makefile. `pnr-fir` copies the RTL and
# this folder out of the tree, runs the OpenROAD flow through detailed route, then `pnr-check-fir`
# fails unless every net is routed without DRC violations and both corners meet setup and hold;
# last, the synthesised netlist runs the gate-level checks (tests/fir/gate).
FIR_PNR_MK     := $(abspath $(lastword $(MAKEFILE_LIST)))
FIR_PNR_ROOT   := $(abspath $(dir $(FIR_PNR_MK))/../..)
FIR_PNR_DIR    := $(FIR_PNR_ROOT)/build/pnr/fir
FIR_PNR_CONFIG := $(FIR_PNR_DIR)/flow/fir/config.mk
FIR_PNR_CORES  ?= $(shell nproc)
FIR_PNR_LOG    := $(FIR_PNR_DIR)/logs/asap7/fir_top/base/5_route_check.log
FIR_PNR_SRCS   := $(filter %.v,$(file <$(FIR_PNR_ROOT)/rtl/fir/fir_rtl.f)) rtl/fir/fir_rtl.f
FIR_PNR_FLOW   := TMPDIR=/tmp $(MAKE) -C $(FIR_PNR_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(FIR_PNR_CONFIG) \
              NUM_CORES=$(FIR_PNR_CORES)

# Sign-off check on the routed database: RC extraction, then the worst slack of each corner.
# Any error stops the script before its PASS line, so a report it cannot read fails the check.
define PNR_CHECK_TCL
source $$::env(SCRIPTS_DIR)/load.tcl
package require json
load_design 5_route.odb 5_route.sdc
set_propagated_clock [all_clocks]
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $$::env(RCX_RULES)
write_spef $$::env(RESULTS_DIR)/5_route.spef
read_spef $$::env(RESULTS_DIR)/5_route.spef
set failures 0
proc verdict {name ok value} {
  if {!$$ok} {incr ::failures}
  puts "pnr check: $$name $$value [expr {$$ok ? {ok} : {FAIL}}]"
}
proc slack_verdict {name slack} {
  verdict "$$name (ps)" [expr {[string is double -strict $$slack] && $$slack >= 0}] $$slack
}
set routed [design_is_routed]
verdict "all nets routed" $$routed $$routed
set metrics_file [open $$::env(LOG_DIR)/5_2_route.json]
set drc [dict get [json::json2dict [read $$metrics_file]] detailedroute__route__drc_errors]
close $$metrics_file
verdict "router DRC violations" [expr {$$drc == 0}] $$drc
foreach corner $$::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    slack_verdict "$$corner $$check worst slack" [sta::worst_slack $$min_max -corner $$corner]
  }
  # The port paths on their own: the hold figure of the interface, which the worst slack above
  # may hide behind an internal path.
  foreach {side ports} [list from [all_inputs -no_clocks] to [all_outputs]] {
    set worst [lindex [find_timing_paths -path_delay min -corner $$corner -$$side $$ports -sort_by_slack] 0]
    slack_verdict "$$corner hold worst slack $$side ports" [get_property $$worst slack]
    report_checks -path_delay min -corner $$corner -$$side $$ports -fields {fanout}
  }
  report_checks -path_delay max -corner $$corner -group_path_count 3 -fields {fanout}
  report_checks -path_delay min -corner $$corner -fields {fanout}
}
puts "pnr check: [expr {$$failures ? {FAIL} : {PASS}}]"
endef

.PHONY: pnr-fir pnr-check-fir
pnr-fir:
	rm -rf $(FIR_PNR_DIR)
	mkdir -p $(FIR_PNR_DIR)
	cd $(FIR_PNR_ROOT) && cp --parents $(FIR_PNR_SRCS) rtl/fir/*.vh flow/fir/* $(FIR_PNR_DIR)
	$(FIR_PNR_FLOW) route
	$(MAKE) -f $(FIR_PNR_MK) pnr-check-fir
	$(MAKE) -f $(FIR_PNR_ROOT)/tests/fir/gate/gate.mk gate-sim-fir

pnr-check-fir: export PNR_CHECK_TCL := $(PNR_CHECK_TCL)
pnr-check-fir:
	printf '%s\n' "$$PNR_CHECK_TCL" > $(FIR_PNR_DIR)/5_route_check.tcl
	$(FIR_PNR_FLOW) RUN_SCRIPT=$(FIR_PNR_DIR)/5_route_check.tcl RUN_LOG_NAME_STEM=5_route_check run
	grep -qx 'pnr check: PASS' $(FIR_PNR_LOG)
