# Post-synthesis timing and area of the fetch unit, ideal clock, no wires
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

report_units

# Slow corner setup
report_worst_slack -max -corner WC -digits 1
report_tns -max -digits 1
report_checks -path_delay max -corner WC -group_path_count 5 -format full_clock_expanded -fields {fanout} -digits 1

# Fast corner hold
report_worst_slack -min -corner BC -digits 1

report_design_area
