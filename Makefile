# Culiacan-IFU build and check targets
SHELL := /bin/bash
BUILD ?= build
BUILDS := default no_uop_cache no_prefetch no_indirect reduced
export BUILD

.PHONY: all ci lint elab test sweep formal coverage mutants synth synth-units netlist netlist-cells netlist-x netlist-test pnr clean

all: lint elab test

# what CI runs on every landing
ci: lint elab test coverage formal mutants

lint:
	scripts/lint.sh $(BUILDS)

elab:
	scripts/elab.sh $(BUILDS)

# the test models are instrumented, so coverage reads the data of this run
test:
	dv/scripts/check_macros.sh
	COVERAGE=1 dv/run_tests.sh

# the rows of dv/tests/sweep.txt on SEEDS seeds from SEED_BASE (40 from 2000)
sweep:
	dv/scripts/sweep.sh

coverage: test
	dv/scripts/coverage.py

formal:
	scripts/formal.sh

mutants:
	python3 scripts/mutants.py run

synth:
	scripts/synth.sh

# every unit on its own, then the top over them and the joined netlists timed
synth-units:
	SYNTH_MODE=units scripts/synth.sh

# the netlists of the last bottom-up run, reset from X and one test
netlist: netlist-cells netlist-x netlist-test

# our flop cell models against the platform's on chains of flops, no netlist needed
netlist-cells:
	scripts/netlist_sim.sh cells

netlist-x:
	scripts/netlist_sim.sh x

netlist-test:
	scripts/netlist_sim.sh test

# layout of one unit (CU_UNIT=<unit>), timed at both corners and checked
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/layout.mk \
  WORK_HOME=$(CURDIR)/$(BUILD)/pnr CU_UNIT=$(CU_UNIT)

# abc hangs with an unset or dumb TERM and a long TMPDIR
pnr: export TMPDIR = /tmp
pnr: export TERM := $(if $(filter-out dumb,$(TERM)),$(TERM),xterm)
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME must point at the OpenROAD flow scripts" >&2; exit 1; }
	$(PNR_FLOW) finish
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/layout_timing.tcl RUN_LOG_NAME_STEM=6_corners
	scripts/pnr_check.py $(BUILD)/pnr $(CU_UNIT)

clean:
	rm -rf $(BUILD)
