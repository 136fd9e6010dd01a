# Repair after clock tree synthesis, as the flow's step does, with the unit's own hold buffer cap
repair_timing -setup_margin 0 -hold_margin 0 -repair_tns 100 \
  -max_buffer_percent $::env(CU_HOLD_BUFFER_PERCENT) -verbose
detailed_placement
check_placement -verbose
