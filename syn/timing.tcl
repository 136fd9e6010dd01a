# Post-synthesis timing and area, ideal clock, no wires
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# A unit run times only the paths inside the unit, unless CU_PORT_DELAYS is
# set, which keeps the constraint file's port delays as a layout has them.
# Its ports reach the other units' logic in the joined netlist, where they are
# timed in every case.
set keep_ports [expr { [info exists ::env(CU_PORT_DELAYS)] && $::env(CU_PORT_DELAYS) eq "1" }]
if { $::env(DESIGN_NAME) ne "cu_ifu" && !$keep_ports } {
  unset_input_delay -clock [get_clocks clk_i] [all_inputs]
  unset_output_delay -clock [get_clocks clk_i] [all_outputs]
}

report_units

# Size
set cells 0
set macros 0
set macro_area 0.0
foreach inst [[ord::get_db_block] getInsts] {
  incr cells
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr { $macro_area + [ord::dbu_to_microns [$master getWidth]] *
      [ord::dbu_to_microns [$master getHeight]] }]
  }
}
puts "cells $cells flops [llength [all_registers -edge_triggered]] macros $macros\
  macro area [format %.0f $macro_area] um^2"
report_design_area

# Setup and hold at each corner
foreach corner $::env(CORNERS) {
  puts "corner $corner\
    setup wns [format %.1f [sta::worst_slack -max -scene $corner]]\
    tns [format %.1f [sta::total_negative_slack -max -scene $corner]]\
    hold wns [format %.1f [sta::worst_slack -min -scene $corner]]"
}
report_checks -path_delay max -group_path_count 5 -format full_clock_expanded -fields {fanout} -digits 1
report_checks -path_delay min -digits 1

# Worst endpoints, grouped by the units that their path passes through
proc unit_of { pin } {
  if { [$pin is_top_level_port] } {
    return port
  }
  set name [get_full_name [$pin instance]]
  set slash [string first / $name]
  if { $slash < 0 } {
    return $::env(DESIGN_NAME)
  }
  return [string range $name 0 [expr { $slash - 1 }]]
}

set clock_pins [get_property [get_clocks clk_i] sources]
set groups [dict create]
foreach path_end [find_timing_paths -path_delay max -group_path_count 3000 -endpoint_path_count 1 \
  -sort_by_slack] {
  # the pins run from the endpoint back to the ideal clock's port
  set pins [lreverse [[$path_end path] pins]]
  if { [lsearch -exact $clock_pins [lindex $pins 0]] >= 0 } {
    set pins [lrange $pins 1 end]
  }
  set route {}
  foreach pin $pins {
    set unit [unit_of $pin]
    if { [lindex $route end] ne $unit } {
      lappend route $unit
    }
  }
  if { ![dict exists $groups $route] } {
    dict set groups $route [list 0 [$path_end slack] [get_full_name [lindex $pins 0]] \
      [get_full_name [$path_end pin]]]
  }
  dict set groups $route [lreplace [dict get $groups $route] 0 0 \
    [expr { [lindex [dict get $groups $route] 0] + 1 }]]
}
puts "endpoint groups: endpoints, worst slack, units passed, worst start, worst end"
dict for {route group} $groups {
  lassign $group count slack start end
  puts [format "%6d %9.1f  %s  %s  %s" $count [sta::time_sta_ui $slack] [join $route " > "] \
    $start $end]
}
