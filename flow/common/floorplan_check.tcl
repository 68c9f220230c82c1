# Timing check of a floorplanned block at the slow corner: the worst setup slack over every path
# that ends at a register's data pin or an output port. The reset tree is not buffered before
# placement, so the recovery and removal checks of the asynchronous resets are left to the
# layout's sign-off. Any error stops the script before its verdict line, so a missing report fails.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_floorplan.odb 2_floorplan.sdc
# The asynchronous set and reset pins of the ASAP7 flops are left out (see above).
set endpoints [all_outputs]
foreach pin [all_registers -data_pins] {
  if {[get_property $pin lib_pin_name] ni {SETN RESETN}} {
    lappend endpoints $pin
  }
}
set worst [lindex [find_timing_paths -path_delay max -corner WC -to $endpoints] 0]
set slack [get_property $worst slack]
report_checks -path_delay max -corner WC -to $endpoints -group_path_count 3 -fields {fanout}
puts "floorplan check: WC setup worst slack (ps) $slack"
puts "floorplan check: cells [llength [get_cells *]]"
report_design_area
puts "floorplan check: [expr {$slack >= 0 ? {PASS} : {FAIL}}]"
