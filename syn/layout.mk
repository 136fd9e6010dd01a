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
# spacing of two tracks (cu_recovery has 1,439 pins on 112 um^2 of cells).
CU_UTILIZATION_cu_recovery = 8
ifneq ($(CU_UTILIZATION_$(CU_UNIT)),)
export CORE_UTILIZATION = $(CU_UTILIZATION_$(CU_UNIT))
endif
