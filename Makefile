SHELL := /bin/bash
export TMPDIR ?= /tmp

.PHONY: all lint test elab coverage model synth synth-stride synth-bank synth-port pnr mutants formal clean

all: lint elab test

lint:
	scripts/lint.sh

test:
	scripts/test.sh

elab:
	scripts/elab.sh

# reads the data that SEA_COVERAGE=1 make test leaves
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
