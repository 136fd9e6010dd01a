# ORFS configuration of the layout of one unit, named by CU_UNIT
CU_UNIT ?=
ifeq ($(filter-out top joined,$(CU_UNIT)),)
$(error CU_UNIT must name a unit of cu_ifu)
endif

CU_PART = $(CU_UNIT)
include $(dir $(lastword $(MAKEFILE_LIST)))units.mk

# layout.sdc reads constraint.sdc from the repository
export CU_ROOT
export SDC_FILE = $(CU_ROOT)/syn/layout.sdc

# A unit with many ports and little logic is limited by its pins, so its core
# is sized for place_pins to find a position for every pin at the default
# spacing of two tracks (cu_recovery has 1,427 pins on 111 um^2 of cells).
CU_UTILIZATION_cu_recovery = 8
ifneq ($(CU_UTILIZATION_$(CU_UNIT)),)
export CORE_UTILIZATION = $(CU_UTILIZATION_$(CU_UNIT))
endif

# The early redirect arbiter registers about 140 input bits straight from its
# ports, so nearly every flop needs hold buffers after clock tree synthesis,
# more than the repair's default cap of 20 % of the instances. For such a unit
# we skip the flow's repair in that step and run the same repair in the step's
# post script with a higher cap.
CU_HOLD_BUFFER_PERCENT_cu_early_arb = 100
ifneq ($(CU_HOLD_BUFFER_PERCENT_$(CU_UNIT)),)
export SKIP_CTS_REPAIR_TIMING = 1
export CU_HOLD_BUFFER_PERCENT = $(CU_HOLD_BUFFER_PERCENT_$(CU_UNIT))
export POST_CTS_TCL = $(CU_ROOT)/syn/cts_repair.tcl
endif
