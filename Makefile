# Culiacan-IFU build and check targets
SHELL := /bin/bash
BUILD ?= build
BUILDS := default no_uop_cache no_prefetch no_indirect
export BUILD

.PHONY: all ci lint elab test formal mutants synth clean

all: lint elab test

# what CI runs on every landing
ci: lint elab test formal mutants

lint:
	scripts/lint.sh $(BUILDS)

elab:
	scripts/elab.sh $(BUILDS)

test:
	dv/scripts/check_macros.sh
	dv/run_tests.sh

formal:
	scripts/formal.sh

mutants:
	python3 scripts/mutants.py run

synth:
	scripts/synth.sh

clean:
	rm -rf $(BUILD)
