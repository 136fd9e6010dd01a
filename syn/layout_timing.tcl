# Routed timing of a unit at each corner, with the parasitics of the final report
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

puts "routed [design_is_routed -verbose]"

# Ports without delays, unclocked flops and loops
puts "check_setup begin"
check_setup -verbose
puts "check_setup end"

# Minimum and maximum delay of every port, read back as the arrival at each
# input and the required time at each output. check_setup only asks for one
# delay of either kind, and a missing one prints as ---.
puts "port delays begin"
puts "ports inputs [llength [all_inputs]] outputs [llength [all_outputs]]"
set clock_ports {}
foreach clock [all_clocks] {
  set sources {}
  foreach source [get_property $clock sources] {
    lappend sources [get_full_name $source]
  }
  puts "clock [get_name $clock] sources [join $sources]"
  lappend clock_ports {*}$sources
}
foreach direction {input output} {
  if {$direction eq "input"} {
    set ports [all_inputs]
  } else {
    set ports [all_outputs]
  }
  foreach port $ports {
    set name [get_full_name $port]
    if {$name in $clock_ports} {
      continue
    }
    foreach corner $::env(CORNERS) {
      sta::redirect_string_begin
      if {$direction eq "input"} {
        report_arrival -scene $corner $port
      } else {
        report_required -scene $corner $port
      }
      set lines [split [string trim [sta::redirect_string_end]] "\n"]
      # An output tied to a constant has no path, so it has no required time
      if {$lines eq {}} {
        sta::redirect_string_begin
        report_constant $port
        set value [lindex [string trim [sta::redirect_string_end]] end]
        set lines [list "none, constant $value"]
      }
      foreach line $lines {
        puts "$direction $name $corner: $line"
      }
    }
  }
}
puts "port delays end"

foreach corner $::env(CORNERS) {
  puts "corner $corner\
    setup wns [format %.1f [sta::worst_slack -max -scene $corner]]\
    tns [format %.1f [sta::total_negative_slack -max -scene $corner]]\
    hold wns [format %.1f [sta::worst_slack -min -scene $corner]]\
    tns [format %.1f [sta::total_negative_slack -min -scene $corner]]"
}

foreach corner $::env(CORNERS) {
  puts "worst paths at $corner"
  report_checks -path_delay max -scenes $corner -format full_clock_expanded -fields {fanout} \
    -digits 1
  report_checks -path_delay min -scenes $corner -format full_clock_expanded -digits 1
}
