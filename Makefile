SHELL := /bin/bash
export TMPDIR ?= /tmp

.PHONY: all lint test regress elab coverage model synth synth-stride synth-bank synth-port synth-layout pnr gate mutants formal clean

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

# the whole layout build, synthesized, then its reset check from X in icarus
gate: synth-layout
	scripts/gate.sh top build/synth/d_pnr/results/asap7/sea_top_d_pnr/base/1_2_yosys.v sea_top \
	  build/gate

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

synth-layout:
	scripts/synth.sh d_pnr

clean:
	rm -rf build
