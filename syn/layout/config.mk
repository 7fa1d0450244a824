# Alappuzha-TLB unit layout settings

# Unit and netlist
# The caller names the unit or the small top (LAYOUT_UNIT) and its synthesis
# netlist (LAYOUT_NETLIST). The flow's own synthesis only copies that netlist.
LAYOUT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = $(LAYOUT_UNIT)
export DESIGN_NICKNAME = $(LAYOUT_UNIT)
export SYNTH_NETLIST_FILES = $(LAYOUT_NETLIST)
export VERILOG_FILES = $(LAYOUT_NETLIST)
export SDC_FILE = $(LAYOUT_DIR)/alp_layout.sdc
export POST_CTS_TCL = $(LAYOUT_DIR)/post_cts.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/final_checks.tcl

# Timing repair after the clock tree
# Leave the flow's own repair out of the clock tree step, which runs before
# the post-CTS hook. The hook repairs setup and hold once the port budgets
# count from the built tree.
export SKIP_CTS_REPAIR_TIMING = 1

# Corners
# The RAM macro has one timing view, so both corners read the same one.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Clock gates
# Synthesis places ICGx clock gates, which the platform lists as cells not to
# use. Take them off that list so that the resizer may size them like any
# other cell. The ICG*DC* gates stay unused, as they do in synthesis.
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*DC*

# RAM macros
# The small top holds the macros of its slice and walk scheduler.
RAM_UNITS = alp_l2_slice alp_walk_sched alp_gls_top
ifneq ($(filter $(LAYOUT_UNIT),$(RAM_UNITS)),)
  export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_128x64.lef
  export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib
endif
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60

# Pins
# Several units have thousands of port bits, more than every second track of
# one layer per side holds at their cell area. Put pins on every track of two
# layers in each direction.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Crossbar size
# The crossbar has about 40,000 port bits, so its pins rather than its cells
# set its size. At 15% cell utilization the pins took every track of the
# edges and the router left a short between two pins on one edge, so the
# core is sized at 14%, which leaves a few tracks spare.
ifeq ($(LAYOUT_UNIT),alp_xbar)
  export CORE_UTILIZATION = 14
endif

# Hold margin
# Repair works on estimated parasitics and leaves many hold paths just above
# zero. Extraction after routing moved such paths by up to 5.4 ps (a crossbar
# input and a slice output ended 0.4 and 0.5 ps below zero), so hold is
# repaired with 10 ps in hand.
export HOLD_SLACK_MARGIN = 10
