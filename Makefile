# Mashhad-BTR build and test entry points
SHELL := /bin/bash
PYTHON ?= python3
TOP := mbt_top
FILELIST := rtl/mbt.f
BENCHES := frontend decim track acq holdover holdover_ind meas output top

include tools/tools.mk

.PHONY: all lint lint-verilator lint-slang test test-header test-long elab synth mutants coverage formal clean $(addprefix test-,$(BENCHES))

all: lint test elab

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall rtl/lint/waivers.vlt -F $(FILELIST) --top-module $(TOP)

lint-slang:
	slang --top $(TOP) -F $(FILELIST) --error-limit=50

test: $(addprefix test-,$(BENCHES)) test-header

# Software register header against the register map that the top bench checks
test-header:
	$(PYTHON) dv/header/check_header.py

$(addprefix test-,$(BENCHES)): test-%:
	$(PYTHON) dv/run.py $*

# Statistical targets over long runs, outside CI (about an hour each)
test-long:
	$(PYTHON) dv/run.py track_long --timeout 5400
	$(PYTHON) dv/run.py acq_long --timeout 3600

FORMAL_PROOFS := fifo_order axis_stream record_stream sequencer_holdover

formal:
	@for proof in $(FORMAL_PROOFS); do \
	  sby -f --prefix build/formal/$$proof formal/$$proof.sby > build/formal_$$proof.log 2>&1; \
	  grep -q "DONE (PASS, rc=0)" build/formal_$$proof.log && echo "PASS $$proof" || { echo "FAIL $$proof"; failed=1; }; \
	done; test -z "$$failed"

coverage:
	$(PYTHON) dv/coverage.py $(BENCHES)

mutants:
	$(PYTHON) dv/mutants/run_mutants.py

clean:
	rm -rf build
