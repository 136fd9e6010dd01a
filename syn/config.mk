# ORFS design configuration of the fetch unit on ASAP7
CU_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
CU_BUILD ?= default

export PLATFORM = asap7
export DESIGN_NAME = cu_ifu
export DESIGN_NICKNAME = cu_ifu

# Sources and build parameters. A build file holds comments, -G top parameters
# and +define+ size overrides, one a line, and any other line stops the flow
# rather than be dropped.
CU_BUILD_FILE = $(CU_ROOT)/rtl/builds/$(CU_BUILD).f
ifneq ($(shell grep -cvE '^(//.*|-G[A-Za-z_0-9]+=[0-9]+|\+define\+[A-Za-z_0-9]+=[0-9]+)$$' $(CU_BUILD_FILE) 2>&1),0)
$(error build file $(CU_BUILD_FILE) is missing or has a line that is not a comment, -G or +define+)
endif
export VERILOG_FILES = $(addprefix $(CU_ROOT)/,$(shell grep -v '^//' $(CU_ROOT)/rtl/cu_ifu.f))
export VERILOG_INCLUDE_DIRS = $(CU_ROOT)/rtl/include
export VERILOG_DEFINES = -D CU_SYNTHESIS -D CU_ASAP7_MACROS \
  $(shell sed -n 's/^+define+\(.*\)$$/-D \1/p' $(CU_BUILD_FILE))
export VERILOG_TOP_PARAMS = $(shell sed -n 's/^-G\([A-Za-z_0-9]*\)=\(.*\)$$/\1 \2/p' $(CU_BUILD_FILE))
export SDC_FILE = $(CU_ROOT)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# the fill unit's placement checks unroll past slang's default of 4,000 iterations
export SYNTH_SLANG_ARGS = --unroll-limit=65536
export ADDER_MAP_FILE =

# Yosys finds arrays over 4,096 bits outside cu_ram_1p, all of them flops by
# design because they are read and written in the same cycle: the FTQ entries,
# the MSHR line buffers and the even and odd arrays of both tag copies, which
# it merges across the eight ways. The limit sits above the largest of them,
# the FTQ entry array, which Yosys counts as 64 rows of 555 bits (35,520).
# The FTQ keeps its prediction metadata in an array of its own to stay under.
export SYNTH_MEMORY_MAX_BITS = 36864

# Memory macros
CU_MACROS = fakeram7_64x256 fakeram_256x128 fakeram_512x8
export ADDITIONAL_LEFS = $(foreach m,$(CU_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(CU_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2
