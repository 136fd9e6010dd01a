# Culiacan-IFU build and check targets
SHELL := /bin/bash
BUILD ?= build
BUILDS := default no_uop_cache no_prefetch no_indirect
export BUILD

.PHONY: all ci lint elab test formal coverage mutants synth clean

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

clean:
	rm -rf $(BUILD)
