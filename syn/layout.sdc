# Layout constraints of a unit, those of synthesis with the reset timed
source $::env(CU_ROOT)/syn/constraint.sdc

# Placement buffers the reset net, so its recovery and removal checks are
# timed in the layout.
unset_path_exceptions -from [get_ports rst_ni]
