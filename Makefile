SHELL := /bin/bash
export TMPDIR ?= /tmp

.PHONY: all lint test elab model synth synth-stride synth-port pnr mutants formal clean

all: lint elab test

lint:
	scripts/lint.sh

test:
	scripts/test.sh

elab:
	scripts/elab.sh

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
	scripts/synth.sh --unit pf_stride h_large SYNTH_MEMORY_MAX_BITS=8192

synth-port:
	scripts/synth.sh --unit port h_default

clean:
	rm -rf build
