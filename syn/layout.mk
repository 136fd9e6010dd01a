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
