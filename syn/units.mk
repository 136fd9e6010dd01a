# ORFS configuration of the bottom-up run, one part at a time
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# CU_PART is a unit name, top or joined. CU_UNITS lists the units of the build.
CU_PART ?= top
CU_UNITS ?=

export FLOW_VARIANT = $(CU_PART)

# Unit parameters set from the build, as cu_ifu passes them down
CU_PARAMS_cu_pred = INDIRECT_EN
CU_PARAMS_cu_csr = UOP_CACHE_EN PREFETCH_EN

ifeq ($(CU_PART),top)
export SYNTH_BLACKBOXES = $(CU_UNITS)
export SYNTH_CANONICALIZE_TCL = $(CU_ROOT)/syn/top_canonicalize.tcl
else ifeq ($(CU_PART),joined)
export SYNTH_NETLIST_FILES = $(foreach part,top $(CU_UNITS),$(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)/$(part)/1_2_yosys.v)
else
export DESIGN_NAME = $(CU_PART)
export VERILOG_TOP_PARAMS = $(foreach param,$(CU_PARAMS_$(CU_PART)),$(shell sed -n 's/^-G$(param)=\(.*\)$$/$(param) \1/p' $(CU_ROOT)/rtl/builds/$(CU_BUILD).f))
endif
