# The flow's repair after clock tree synthesis, with the unit's own hold buffer cap
repair_timing_helper -max_buffer_percent $::env(CU_HOLD_BUFFER_PERCENT)
detailed_placement
check_placement -verbose
