SHELL := /bin/bash
export TMPDIR ?= /tmp

.PHONY: all lint test regress elab coverage model synth synth-stride synth-bank synth-port pnr mutants formal clean

all: lint elab test

lint:
	scripts/lint.sh

test:
	scripts/test.sh

# the test list of make test and every further seed and corner entry
regress:
	scripts/test.sh --regress

elab:
	scripts/elab.sh

# reads the data that make test or make regress leaves
coverage:
	scripts/coverage.sh

model:
	$(MAKE) -C model

synth:
	scripts/synth.sh

pnr:
	scripts/pnr.sh

mutants:
	scripts/mutants.py run --ci

formal:
	scripts/formal.sh

synth-stride:
	scripts/synth.sh --unit pf_stride h_large

synth-bank:
	scripts/synth.sh --unit bank h_default

synth-port:
	scripts/synth.sh --unit port h_default

clean:
	rm -rf build
