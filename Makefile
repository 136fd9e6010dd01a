# Culiacan-IFU build and check targets
SHELL := /bin/bash
BUILD ?= build
BUILDS := default no_uop_cache no_prefetch no_indirect
export BUILD

.PHONY: all lint test elab mutants model synth pnr clean

all: lint elab test

lint:
	scripts/lint.sh $(BUILDS)

elab:
	scripts/elab.sh $(BUILDS)

test:
	dv/run_tests.sh

mutants:
	scripts/mutants.sh run

model:
	scripts/model.sh

synth:
	scripts/synth.sh

pnr:
	scripts/pnr.sh

clean:
	rm -rf $(BUILD)
