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
