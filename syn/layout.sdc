# Layout constraints of a unit, those of synthesis with the reset timed

# The flow reads abc's delay target from the text of this file, not from the
# file it sources, so the period of constraint.sdc is repeated here.
set clk_period 2778
source $::env(CU_ROOT)/syn/constraint.sdc

# Placement buffers the reset net, so its recovery and removal checks are
# timed in the layout.
unset_path_exceptions -from [get_ports rst_ni]
