# Layout of one unit of Mashhad-BTR on ASAP7, read by the stock flow
# PNR_UNIT, PNR_TOP, PNR_NETLIST and PNR_ROOT come from the make target.

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_UNIT)

# Netlist from synthesis
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_ROOT)/syn/mbt_top.sdc

# RAM macros
# Every macro that the RAM wrapper can pick is listed, so one config serves
# all units. Only their abstracts exist, so their GDS is allowed to be empty.
MBT_MACROS = fakeram7_2048x39 fakeram7_128x64 fakeram_256x64
export ADDITIONAL_LEFS = $(foreach macro,$(MBT_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MBT_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
# The macros have one Liberty view, which is read at both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Per-unit settings come first, so that the defaults below give way
-include $(PNR_ROOT)/syn/pnr/$(PNR_UNIT).mk

# Floorplan and placement defaults
export CORE_UTILIZATION ?= 50
export PLACE_DENSITY_LB_ADDON ?= 0.10
export TNS_END_PERCENT ?= 100
export HOLD_SLACK_MARGIN ?= 5
export SETUP_SLACK_MARGIN ?= 0

# Recovery and removal checks in every step that times or repairs
MBT_TIMED_STEPS = FLOORPLAN GLOBAL_PLACE RESIZE REPAIR_TIMING_POST_PLACE CTS GLOBAL_ROUTE FINAL_REPORT
$(foreach step,$(MBT_TIMED_STEPS),$(eval export PRE_$(step)_TCL = $(PNR_ROOT)/syn/pnr/checks.tcl))

# Hold repair with a wider buffer budget, after the clock tree
export POST_CTS_TCL = $(PNR_ROOT)/syn/pnr/hold.tcl

# Sign-off figures per corner, after the final report
export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/syn/pnr/signoff.tcl

