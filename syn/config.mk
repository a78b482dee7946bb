# Layout of one block in OpenROAD-flow-scripts. The make call names the
# block (DESIGN_NAME, FLOW_VARIANT) and hands in its netlist.

export PLATFORM = asap7
export DESIGN_NAME ?= eb_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
export SDC_FILE = $(abspath $(SYN_DIR)eb_top.sdc)
export VERILOG_FILES ?= $(SYNTH_NETLIST_FILES)

# RAM macros
MACRO_NAMES := fakeregfile_128x64 fakeram7_256x256 fakeram7_256x32 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_HOME)/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_HOME)/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# The macros have a hundred or more pins on one edge, on M4. The macro
# placer keeps cells 10 um off that edge, and macro_pin_edges.tcl keeps M3
# and M5 wires off it, so that the router reaches the pins on M4 alone.
export MACRO_PLACE_HALO = 10 10
export POST_MACRO_PLACE_TCL = $(abspath $(SYN_DIR)macro_pin_edges.tcl)

# Slow corner for optimisation, and both corners for timing. The macro
# models have one corner only, so they serve in both.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
core_utilization.default := 45

# eb_tag_chain brings every tap out as a port, so the pins set its die. In
# the units with RAM macros, the macros and their halos set it.
core_utilization.eb_tag_chain := 12
core_utilization.eb_timing := 18
core_utilization.eb_align := 15

# eb_readout has its macros placed in columns by readout_macros.tcl, on a
# die sized for those columns.
die_area.eb_readout := 0 0 284 258
core_area.eb_readout := 2 2 282 256
macro_placement.eb_readout := $(SYN_DIR)readout_macros.tcl
place_pins_args.eb_readout := -exclude left:* -exclude right:*

# The bunch-position tables stand in a row along the bottom of the core,
# placed by bunch_macros.tcl, with the die sized for that row. The pins keep
# to the top edge and to the sides above the macros.
bunch_row_pins := -exclude bottom:* -exclude left:0-175 -exclude right:0-175
die_area.eb_bunch_ped := 0 0 332 200
core_area.eb_bunch_ped := 2 2 330 198
macro_placement.eb_bunch_ped := $(SYN_DIR)bunch_macros.tcl
place_pins_args.eb_bunch_ped := $(bunch_row_pins)
die_area.eb_bunch_learn := 0 0 94 200
core_area.eb_bunch_learn := 2 2 92 198
macro_placement.eb_bunch_learn := $(SYN_DIR)bunch_macros.tcl
place_pins_args.eb_bunch_learn := $(bunch_row_pins)

# The whole slice adds its rows above the table row, and its three register
# files along the top edge.
die_area.eb_slice := 0 0 332 224
core_area.eb_slice := 2 2 330 222
macro_placement.eb_slice := $(SYN_DIR)bunch_macros.tcl
place_pins_args.eb_slice := $(bunch_row_pins)

ifneq ($(die_area.$(DESIGN_NAME)),)
export DIE_AREA = $(die_area.$(DESIGN_NAME))
export CORE_AREA = $(core_area.$(DESIGN_NAME))
else
export CORE_UTILIZATION ?= $(or $(core_utilization.$(DESIGN_NAME)),$(core_utilization.default))
endif
ifneq ($(macro_placement.$(DESIGN_NAME)),)
export MACRO_PLACEMENT_TCL = $(abspath $(macro_placement.$(DESIGN_NAME)))
endif
ifneq ($(place_pins_args.$(DESIGN_NAME)),)
export PLACE_PINS_ARGS = $(place_pins_args.$(DESIGN_NAME))
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# timing repair
# The age adder of the copy engine in eb_readout starts at a tag port and
# carries hold buffers for its short bits. The detailed route cost that unit
# about 40 ps of setup slack after the last repair, at global routing, so it
# keeps 50 ps in hand there. The threshold compare of eb_decide in the whole
# slice starts at the tag port in the same way and missed WC by 30 ps without
# a margin once the slice held four coefficient sets.
setup_slack_margin.default := 0
setup_slack_margin.eb_readout := 50
setup_slack_margin.eb_slice := 50
export SETUP_SLACK_MARGIN = $(or $(setup_slack_margin.$(DESIGN_NAME)),$(setup_slack_margin.default))

# The pipeline memory macros of eb_readout get their clock some 230 ps
# before the copy engine registers that capture their read data.
# With the margin of 5 ps, extraction after routing left one of those paths
# 0.5 ps short of hold at WC, so that unit keeps a wider margin.
# The table macros of the bunch-position unit need 50 ps of hold on their
# address pins and get their clock about 20 ps after the port registers. With
# 5 ps, the whole slice missed hold at BC by 3.3 ps on addr_in[9] of a table,
# so the slice and the unit keep the readout's margin.
hold_slack_margin.default := 5
hold_slack_margin.eb_readout := 15
hold_slack_margin.eb_bunch_ped := 15
hold_slack_margin.eb_slice := 15
export HOLD_SLACK_MARGIN = $(or $(hold_slack_margin.$(DESIGN_NAME)),$(hold_slack_margin.default))

# The router takes the long vertical runs to the table pins on M7 where the
# global route, on whose estimates hold is repaired, had them on M3, so the
# slice lost up to 48 ps of hold there at BC and missed by 2.8 ps at wd_in[17]
# of a table. The slice and eb_bunch_ped, which keep 15 ps above for that
# reason, repair hold once more on the extracted wires of the detailed route.
routed_hold_slack_margin.eb_bunch_ped := 5
routed_hold_slack_margin.eb_slice := 5
ifneq ($(routed_hold_slack_margin.$(DESIGN_NAME)),)
export ROUTED_HOLD_SLACK_MARGIN = $(routed_hold_slack_margin.$(DESIGN_NAME))
export POST_DETAIL_ROUTE_TCL = $(abspath $(SYN_DIR)../tools/route_repair.tcl)
endif
export TNS_END_PERCENT = 100
