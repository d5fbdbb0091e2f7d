export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.65
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# small units with wide ports need a pin on every track to fit on the edge
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# repair leaves a little slack, as the final extraction differs from the estimate
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN = 20

# Every input path of the whole pseudo channel is padded for hold, and its
# routed wires came out up to 110 ps slower than the global routes that
# repair saw, so repair there keeps 120 ps of setup slack.
ifeq ($(PNR_UNIT),bhm_pc)
export SETUP_SLACK_MARGIN = 120
export HOLD_REPAIR_SETUP_MARGIN = 120
endif

# The host port's AXI inputs reach flops straight from the port as well as
# through the burst decode, and hold padding on the shared nets cost the AR
# decode up to 600 ps, so the second hold repair there keeps 60 ps of setup
# slack. Its clock tree reaches the flops about 400 ps after the edge, which
# leaves the output paths the least room, so repair there keeps 50 ps of
# setup slack.
ifeq ($(PNR_UNIT),bhm_host_port)
export SETUP_SLACK_MARGIN = 50
export HOLD_REPAIR_SETUP_MARGIN = 60
endif

# setup at the slow corner, hold checked at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

ifneq ($(strip $(PNR_MACROS)),)
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# room for the macros and their halos
export CORE_UTILIZATION = 30

# a unit's own macro placement, where it has one
ifneq ($(wildcard $(PNR_HOME)/$(PNR_UNIT)_macros.tcl),)
export MACRO_PLACEMENT_TCL = $(PNR_HOME)/$(PNR_UNIT)_macros.tcl
endif
endif

export POST_CTS_TCL = $(PNR_HOME)/repair_hold.tcl
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/unit_report.tcl
