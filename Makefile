# Culiacan-IFU build and check targets
SHELL := /bin/bash
BUILD ?= build
BUILDS := default no_uop_cache no_prefetch no_indirect
export BUILD

.PHONY: all ci lint test elab mutants clean

all: lint elab test

# what CI runs on every landing
ci: lint elab test

lint:
	scripts/lint.sh $(BUILDS)

elab:
	scripts/elab.sh $(BUILDS)

test:
	dv/run_tests.sh

mutants:
	scripts/mutants.py run

.PHONY: synth
synth:
	scripts/synth.sh

clean:
	rm -rf $(BUILD)
