# Layout of one unit on ASAP7 under the stock flow, from the netlist of make synth.
# The Makefile sets UNIT and SYNTH_FOLDER (the folder of make synth for that unit and build).

CONFIG_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(notdir $(SYNTH_FOLDER))

export SYNTH_NETLIST_FILES = $(abspath $(SYNTH_FOLDER)/netlist.v)
export SDC_FILE = $(CONFIG_DIR)smo.sdc

# Register-file and RAM macros that the netlist instantiates
MACROS := $(sort $(shell grep -ohE '\b(fakeram7|fakeregfile)_[0-9]+x[0-9]+\b' $(SYNTH_NETLIST_FILES)))
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for the flow's own steps, fast corner for hold. The macros have
# one Liberty file each, which both corners read.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Core sized from the synthesized cell and macro area
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# A unit with many ports for its area gets a core large enough for its pins
# instead. At 50% the die edge of smo_seq has 11,616 pin places for its 12,189
# ports, so core_for_pins.tcl lowers the utilization until every pin has a
# track of the pin layers (IO_PLACER_H, IO_PLACER_V), clear of the placer's
# corners. Every other unit keeps 50%.
export PRE_FLOORPLAN_TCL = $(CONFIG_DIR)core_for_pins.tcl

# The flow clears the pin layers' variables before the floorplan, so the
# script gets them under a name of ours.
export CORE_PIN_LAYERS = $(IO_PLACER_H) $(IO_PLACER_V)

# The SDC gives every data port a driver and a load, so the ports get no
# buffers of their own, which on the small units would take more area than
# their logic.
export DONT_BUFFER_PORTS = 1

# Small units have wide buses: pins may take every track of their layers
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Every hold repair (at CTS, in hold_first.tcl and after global routing)
# times both corners. The last one works on global-route estimates, and the
# routed wires then took up to 11.3 ps of hold away at the fast corner
# (smo_cmac of the precoder build, which missed by 1.3 ps under a margin of
# 10), so the flow's repairs aim 20 ps past zero.
export HOLD_SLACK_MARGIN = 20

# rst_n is timed from clock tree synthesis on, once placement has buffered it
export PRE_CTS_TCL = $(CONFIG_DIR)time_reset.tcl

# A second hold repair after the clock tree (hold_first.tcl), then the
# latency at the registers that smo.sdc's port delays take
export POST_CTS_TCL = $(CONFIG_DIR)post_cts.tcl

# Timing at each corner and the other sign-off counts, for pnr_report.py
export POST_FINAL_REPORT_TCL = $(CONFIG_DIR)signoff_report.tcl
