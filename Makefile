# Culiacan-IFU build and check targets
SHELL := /bin/bash
BUILD ?= build
BUILDS := default no_uop_cache no_prefetch no_indirect
export BUILD

.PHONY: all ci lint elab test formal coverage mutants synth synth-units clean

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

clean:
	rm -rf $(BUILD)
