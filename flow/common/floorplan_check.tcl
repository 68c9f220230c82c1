# Timing check of a floorplanned block at the slow corner: the worst setup slack over every path
# that ends at a register's data pin or an output port. The reset tree is not buffered before
# placement, so the recovery and removal checks of the asynchronous resets are left to the
# layout's sign-off. Any error stops the script before its verdict line, so a missing report fails.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_floorplan.odb 2_floorplan.sdc
set endpoints [concat [all_registers -data_pins] [all_outputs]]
set worst [lindex [find_timing_paths -path_delay max -corner WC -to $endpoints] 0]
set slack [get_property $worst slack]
report_checks -path_delay max -corner WC -to $endpoints -group_path_count 3 -fields {fanout}
set area 0.0
foreach inst [get_cells *] {
  set area [expr {$area + [get_property [get_property $inst liberty_cell] area]}]
}
puts "floorplan check: WC setup worst slack (ps) $slack"
puts "floorplan check: cells [llength [get_cells *]], cell area (um2) [format %.0f $area]"
puts "floorplan check: [expr {$slack >= 0 ? {PASS} : {FAIL}}]"
