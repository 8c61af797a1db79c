# Mashhad-BTR build and test entry points
SHELL := /bin/bash
PYTHON ?= python3
TOP := mbt_top
FILELIST := rtl/mbt.f

# Telemetry demodulator, the second top level
TLM_TOP := mbt_tlm_top
TLM_FILELIST := rtl/tlm.f
TLM_BENCHES := tlm_front tlm_sync tlm_carrier tlm_output tlm_ctrl tlm_demod tlm_top

BENCHES := frontend decim track acq holdover holdover_ind meas output top $(TLM_BENCHES)

# Units laid out one at a time, as unit:top:file lists (joined by +), outside CI
LAYOUT_UNITS := frontend:mbt_frontend:frontend decim:mbt_decim:decim track:mbt_track:track \
    agc:mbt_agc:track cn0:mbt_cn0_est:track acq:mbt_acq:acq holdover:mbt_holdover:track+holdover \
    meas:mbt_meas:track+meas output:mbt_output:output regs:mbt_apb_regs:ctrl \
    sequencer:mbt_sequencer:ctrl nco_steer:mbt_nco_steer:ctrl

# Layout, equivalence and gate-level runs, outside CI
.PHONY: pnr equiv gl gl-netlist gl-reset gl-top

include tools/tools.mk

.PHONY: all lint lint-verilator lint-slang lint-tlm synth-tlm test test-header test-long elab synth mutants mutants-assert mutants-equiv coverage formal formal-sim clean $(addprefix test-,$(BENCHES))

all: lint test elab

lint: lint-verilator lint-slang lint-tlm

lint-verilator:
	verilator --lint-only -Wall rtl/lint/waivers.vlt -F $(FILELIST) --top-module $(TOP)

lint-slang:
	slang --top $(TOP) -F $(FILELIST) --error-limit=50

lint-tlm:
	verilator --lint-only -Wall rtl/lint/waivers.vlt rtl/lint/tlm_waivers.vlt -F $(TLM_FILELIST) --top-module $(TLM_TOP)
	slang --top $(TLM_TOP) -F $(TLM_FILELIST) --error-limit=50

# Synthesis of the telemetry demodulator alone
synth-tlm:
	$(MAKE) synth TOP=$(TLM_TOP) FILELIST=$(TLM_FILELIST)

# Every bench is built once, side by side, and all tests share one pool of jobs.
# The builds carry line and branch counters, so make coverage reads this run.
# Tests marked long in a tests.list are left to make test-long. Each test's
# bound is its cycle watchdog; the wall-clock limit only guards against a hung
# simulator, and the longest top-level tests come near an hour when the proofs
# share the machine.
test: test-header
	$(PYTHON) dv/run.py --coverage --timeout 5400 $(BENCHES)

# Software register header against the register map that the top bench checks
test-header:
	$(PYTHON) dv/header/check_header.py
	$(PYTHON) dv/header/check_tlm_header.py

$(addprefix test-,$(BENCHES)): test-%:
	$(PYTHON) dv/run.py $*

# Statistical benches over long runs (about an hour each) and the top-level
# tests marked long, outside CI. Every release runs it.
test-long:
	$(PYTHON) dv/run.py track_long --timeout 5400
	$(PYTHON) dv/run.py acq_long --timeout 3600
	$(PYTHON) dv/run.py top --long
	$(PYTHON) dv/run.py tlm_demod_long --timeout 36000
	$(PYTHON) dv/run.py tlm_top_long

FORMAL_PROOFS := fifo_order axis_stream record_stream sequencer_holdover adder_sums tlm_symbol_fifo \
    farrow_retime

# Harness testbenches in the simulator, as bench:seed[:parameter=value]
FORMAL_SIM_RUNS := record_fifo:1 record_fifo:2 record_fifo:3 axis_tx:1 axis_tx:2 axis_tx:3 \
    record_stream:1 record_stream:2 record_stream:3 sequencer:12 sequencer:14 \
    sequencer:1:SETTING_MAX=2 sequencer:3:SETTING_MAX=2 sequencer:1:SETTING_MAX=3 \
    sequencer:3:SETTING_MAX=3 tlm_symbol_fifo:1 tlm_symbol_fifo:2 tlm_symbol_fifo:3 \
    tlm_packet_life:1 tlm_packet_life:2 tlm_packet_life:3

# Proofs run side by side and the harness testbenches after them. A proof that
# fails, errs or is left undecided fails the target, as does a failed run.
# The adder proofs must match the sizes that the elaborated design uses.
formal:
	@mkdir -p build/formal
	@$(PYTHON) formal/adder_sizes.py || { echo "FAIL adder_sums (sizes)"; exit 1; }
	@for proof in $(FORMAL_PROOFS); do \
	  ( timeout 3000 sby -f --prefix build/formal/$$proof formal/$$proof.sby > build/formal/$$proof.log 2>&1; \
	    echo $$? > build/formal/$$proof.rc ) & \
	done; wait; \
	passed=0; failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  if [ "$$(cat build/formal/$$proof.rc)" = 0 ] && grep -q "DONE (PASS, rc=0)" build/formal/$$proof.log; then \
	    echo "PASS $$proof"; passed=$$((passed + 1)); \
	  else echo "FAIL $$proof (see build/formal/$$proof.log)"; failed=$$((failed + 1)); fi; \
	done; echo "$$passed passed, $$failed failed"; \
	$(MAKE) --no-print-directory formal-sim || failed=$$((failed + 1)); \
	test $$failed = 0

coverage:
	$(PYTHON) dv/coverage.py $(BENCHES)

mutants:
	$(PYTHON) dv/mutants/run_mutants.py

# Faults in the halfband engine that must each fire one named rate assertion, outside CI
mutants-assert:
	$(PYTHON) dv/mutants/run_mutants.py --assertion-faults

# Surviving planted faults proved equivalent, each proof also run on faults
# that are not equivalent, which it must reject
mutants-equiv:
	$(PYTHON) dv/mutants/equiv/prove.py

clean:
	rm -rf build
