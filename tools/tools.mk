# Team tool commands. Everything that names the synthesis, layout,
# simulation or equivalence tool lives in this folder.

ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_BUILD := build/syn

# Structural checks: no latch, combinational loop, undriven or multiply driven net
elab:
	gatesyn lint --top $(TOP) --rules chip --no-latches -F $(FILELIST)

# Synthesis at the slow corner: the whole design by default, or one unit
# alone with UNIT=frontend (its top is mbt_<unit> unless TOP is given)
SYN_THREADS ?= 4
SYN_EFFORT ?= medium
ifdef UNIT
SYN_TOP := $(if $(filter command line,$(origin TOP)),$(TOP),mbt_$(UNIT))
SYN_LISTS := rtl/common/common.f rtl/$(UNIT)/$(UNIT).f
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
