# Post-synthesis timing and area of the fetch unit, ideal clock, no wires
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

report_units

# Setup, worst over the WC and BC corners
report_worst_slack -max -digits 1
report_tns -max -digits 1
report_checks -path_delay max -group_path_count 5 -format full_clock_expanded -fields {fanout} -digits 1

# Hold
report_worst_slack -min -digits 1

report_design_area
