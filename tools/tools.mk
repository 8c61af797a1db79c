# Team tool commands. Everything that names the synthesis, layout,
# simulation or equivalence tool lives in this folder.

ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_BUILD := build/syn

# Structural checks: no latch, combinational loop, undriven or multiply driven net
elab:
	gatesyn lint --top $(TOP) --rules chip --no-latches -F $(FILELIST)
	gatesyn lint --top $(TLM_TOP) --rules chip --no-latches -F $(TLM_FILELIST)

# Synthesis at the slow corner: the whole design by default, or one unit
# alone with UNIT=frontend (its top is mbt_<unit> unless TOP is given)
SYN_THREADS ?= 4
SYN_EFFORT ?= medium
ifdef UNIT
SYN_TOP := $(if $(filter command line,$(origin TOP)),$(TOP),mbt_$(UNIT))
# The holdover and measurement units use adders and multipliers of the tracking unit
SYN_LISTS := rtl/common/common.f $(if $(filter track,$(UNIT)),,rtl/track/track.f) rtl/$(UNIT)/$(UNIT).f
else
SYN_TOP := $(TOP)
SYN_LISTS := $(FILELIST)
endif
SYN_DIR := $(SYN_BUILD)/$(SYN_TOP)

synth:
	rm -rf $(SYN_DIR)
	mkdir -p $(SYN_DIR)
	TMPDIR=/tmp gatesyn --run-record $(SYN_DIR)/run.json tools/synth.tcl \
	    $(SYN_TOP) "$(SYN_LISTS)" syn/mbt_top.sdc $(SYN_DIR) $(ASAP7_LIB_DIR) $(SYN_THREADS) $(SYN_EFFORT) \
	    2>&1 | tee $(SYN_DIR)/synth.log; exit $${PIPESTATUS[0]}

# Second simulator for the benches: make test SIM=team
ifeq ($(SIM),team)
export MBT_SIM_BUILD := true
export MBT_SIM_RUN := poppy sim -F {bench_f} --top {top} --seed {seed}
endif

# Formal harnesses in the simulator. FORMAL_SIM_RUNS (in the Makefile) gives
# bench:seed or bench:seed:NAME=VALUE, the last a parameter of the testbench.
# A run passes when it exits 0, reports no error and reaches its summary.
FORMAL_SIM_BUILD := build/formal/sim

formal-sim:
	@mkdir -p $(FORMAL_SIM_BUILD)
	@failed=0; \
	for run in $(FORMAL_SIM_RUNS); do \
	  IFS=: read -r bench seed param <<< "$$run"; \
	  log=$(FORMAL_SIM_BUILD)/$$bench-$$seed$${param:+-$$param}.log; \
	  poppy sim -F formal/sim/$$bench.f --top mbt_$${bench}_props_tb --seed $$seed \
	    $${param:+-G $$param} > $$log 2>&1; status=$$?; \
	  if [ $$status = 0 ] && grep -q "^covers:" $$log && ! grep -q "ERROR" $$log; then \
	    echo "PASS $$run"; \
	  else echo "FAIL $$run (see $$log)"; failed=$$((failed + 1)); fi; \
	done; test $$failed = 0

# Layout, unit by unit: synthesis with the inner stages kept for the
# equivalence check, then the stock flow with the router as its OpenROAD.
# The RTL is copied first, because it can change while a layout runs, and
# the equivalence check must read the same text as synthesis. The flow is
# started without this make's flags, as it does not run in parallel, so make
# -j3 pnr lays out three units at a time.
# LAYOUT_UNITS (in the Makefile) gives unit:top:file-list for each unit.
PNR_BUILD := build/pnr
PNR_CORES ?= 4
layout_top = $(word 2,$(subst :, ,$(filter $(1):%,$(LAYOUT_UNITS))))
layout_list = $(word 3,$(subst :, ,$(filter $(1):%,$(LAYOUT_UNITS))))
layout_files = $(foreach list,$(subst +, ,$(call layout_list,$(1))),rtl/$(list)/$(list).f)
LAYOUT_NAMES := $(foreach unit,$(LAYOUT_UNITS),$(firstword $(subst :, ,$(unit))))

pnr: $(addprefix pnr-,$(LAYOUT_NAMES))
	$(PYTHON) syn/pnr_report.py $(addprefix $(PNR_BUILD)/,$(LAYOUT_NAMES))

# Synthesis ends with 1 where its own timing estimate misses, which layout
# may still close, so only a 2 (a report or constraint it cannot read) stops.
$(addprefix pnr-,$(LAYOUT_NAMES)): pnr-%:
	rm -rf $(PNR_BUILD)/$*
	mkdir -p $(PNR_BUILD)/$*/syn
	{ git rev-parse --short HEAD; git status --short rtl; } > $(PNR_BUILD)/$*/rtl_commit.txt
	cp -r rtl $(PNR_BUILD)/$*/rtl
	SYN_STAGES=$(PNR_BUILD)/$*/syn/stages TMPDIR=/tmp \
	  gatesyn --run-record $(PNR_BUILD)/$*/syn/run.json tools/synth.tcl \
	    $(call layout_top,$*) "$(addprefix $(PNR_BUILD)/$*/,rtl/common/common.f $(call layout_files,$*))" \
	    syn/mbt_top.sdc $(PNR_BUILD)/$*/syn $(ASAP7_LIB_DIR) $(SYN_THREADS) $(SYN_EFFORT) \
	    > $(PNR_BUILD)/$*/syn/synth.log 2>&1; test $$? -le 1
	MAKEFLAGS= make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(CURDIR)/$(PNR_BUILD)/$* OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(PNR_CORES) \
	  PNR_ROOT=$(CURDIR) PNR_UNIT=$* PNR_TOP=$(call layout_top,$*) \
	  PNR_NETLIST=$(CURDIR)/$(PNR_BUILD)/$*/syn/$(call layout_top,$*).v \
	  > $(PNR_BUILD)/$*/flow.log 2>&1
	$(PYTHON) syn/pnr_report.py $(PNR_BUILD)/$*

# Equivalence of each routed unit with its RTL. The checker refuses inputs in
# its own folder, so they are copied one folder below it. Where the reference
# holds an x (a default arm, an index past an end), the x is a don't-care of
# the source and the job says so.
EQ_BUILD := build/eq
EQ_WALL ?= 3000
EQ_MACROS := fakeram7_2048x39 fakeram7_128x64 fakeram_256x64
EQ_LIBS = $(filter-out %FAKE.lib,$(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_*_RVT_SS_nldm_*.lib*)) \
    $(foreach macro,$(EQ_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)
comma := ,

equiv: $(addprefix equiv-,$(LAYOUT_NAMES))

$(addprefix equiv-,$(LAYOUT_NAMES)): equiv-%:
	rm -rf $(EQ_BUILD)/$*
	mkdir -p $(EQ_BUILD)/$*/in
	cp $(PNR_BUILD)/$*/results/asap7/$*/base/6_final.v $(EQ_BUILD)/$*/in/net.v
	cp -r $(PNR_BUILD)/$*/syn/stages $(EQ_BUILD)/$*/in/stages
	cd $(EQ_BUILD)/$* && gatesyn ref --top $(call layout_top,$*) -o in/ref.v --findings in/ref.findings \
	  -D MBT_RAM_MACROS $(foreach macro,$(EQ_MACROS),--lib $(ASAP7_LIB_DIR)/$(macro).lib) \
	  $(foreach list,rtl/common/common.f $(call layout_files,$*),-F $(CURDIR)/$(PNR_BUILD)/$*/$(list)) > ref.log 2>&1
	golden_x=free; \
	  if grep -qE '^(x|undriven|full_case|parallel_case) ' $(EQ_BUILD)/$*/in/ref.findings; then golden_x=dont_care; fi; \
	  printf '%s\n' "input_paths:" \
	  "  - ['in/ref.v', 'in/ref.v.boxes']" "  - ['in/net.v', 'in/ref.v.boxes']" \
	  "verilog_design1_top: '$(call layout_top,$*)'" "verilog_design2_top: '$(call layout_top,$*)'" \
	  "liberty_files: [$(subst $() ,$(comma) ,$(strip $(EQ_LIBS)))]" \
	  "mode: replace" "golden_x: $$golden_x" "coarse_cells: true" "clock: ['clk_i']" \
	  "hints: ['in/stages']" "threads: 2" "budget_wall_s: $(EQ_WALL)" "report_json: report.json" \
	  > $(EQ_BUILD)/$*/job.yaml
	cd $(EQ_BUILD)/$* && eqcheck --config job.yaml > eqcheck.log 2>&1; status=$$?; \
	  grep -h "Verdict" eqcheck.log; echo "$* eqcheck exit $$status"; test $$status = 0

# Gate-level runs of the whole design in Poppy: reset from unknown register
# values in four states, and one test of the top-level bench (GL_TEST) in a
# compiled two-state build. The netlist keeps the blocks' ports as written,
# because the top-level bench reads some of them. make gl is the release run.
GL_BUILD := build/gl
GL_TEST ?= main_lock_centre
GL_THREADS ?= 1
GL_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELLS = $(wildcard $(GL_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v) $(GL_CELL_DIR)/empty.v
GL_NET = $(CURDIR)/$(GL_BUILD)/net/mbt_top_gates.v
GL_SIM = poppy sim -nospecify --timescale 1ns/1ps $(GL_CELLS) $(GL_NET)

.PHONY: gl-top-build gl-top-four

gl: gl-reset gl-top

gl-netlist:
	rm -rf $(GL_BUILD)/syn $(GL_BUILD)/net
	mkdir -p $(GL_BUILD)/syn $(GL_BUILD)/net
	SYN_KEEP_PORTS=1 TMPDIR=/tmp gatesyn --run-record $(GL_BUILD)/syn/run.json tools/synth.tcl \
	  $(TOP) $(FILELIST) syn/mbt_top.sdc $(GL_BUILD)/syn $(ASAP7_LIB_DIR) $(SYN_THREADS) $(SYN_EFFORT) \
	  > $(GL_BUILD)/syn/synth.log 2>&1; test $$? -le 1
	sed 's/^module $(TOP)(/module mbt_top_gates(/' $(GL_BUILD)/syn/$(TOP).v > $(GL_BUILD)/net/mbt_top_gates.v
	grep -q '^module mbt_top_gates(' $(GL_BUILD)/net/mbt_top_gates.v

gl-reset: gl-netlist
	mkdir -p $(GL_BUILD)/reset
	cd $(GL_BUILD)/reset && $(GL_SIM) -F $(CURDIR)/dv/gl/reset.f --top tb_gl_reset --seed 1 > sim.log 2>&1; \
	  status=$$?; tail -3 sim.log; test $$status = 0 && grep -q '^TEST PASSED' sim.log

# Two-state compiled build of the top-level bench on the netlist. A build
# that falls back to the slow form would take days on the main path, so it
# fails instead.
gl-top-build: gl-netlist
	rm -rf $(GL_BUILD)/fast
	mkdir -p $(GL_BUILD)/fast
	cd $(GL_BUILD)/fast && poppy verilate --binary --timing --threads $(GL_THREADS) -j $(SYN_THREADS) \
	  -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique --timescale 1ns/1ps \
	  --top-module tb_top $(GL_CELLS) $(GL_NET) -F $(CURDIR)/dv/gl/top.f -Mdir obj -o Vtb > build.log 2>&1
	! grep 'stepped down to a slower program' $(GL_BUILD)/fast/build.log

gl-top: gl-top-build
	$(PYTHON) dv/gl/run_top.py --test $(GL_TEST) --out $(GL_BUILD)/top/$(GL_TEST) -- \
	  $(CURDIR)/$(GL_BUILD)/fast/obj/Vtb +verilator+seed+'{seed}' +verilator+rand+reset+2

# The same test in four states, about a quarter slower
gl-top-four: gl-netlist
	$(PYTHON) dv/gl/run_top.py --test $(GL_TEST) --out $(GL_BUILD)/top_four/$(GL_TEST) -- \
	  $(GL_SIM) -F $(CURDIR)/dv/gl/top.f --top tb_top --seed '{seed}'
