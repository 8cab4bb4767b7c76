export DESIGN_NAME = $(LAYOUT_UNIT)
export DESIGN_NICKNAME = $(LAYOUT_UNIT)
export PLATFORM = asap7

# NETLIST AND CONSTRAINTS
export SYNTH_NETLIST_FILES = $(LAYOUT_NETLIST)
export SDC_FILE = $(LAYOUT_DIR)/unit.sdc

# CORNERS
# The RAM macro has one Liberty view, which serves both corners.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 45
# Pins take every track of their layers, because several units have more port bits
# than cells.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export PLACE_DENSITY_LB_ADDON ?= 0.15
export MACRO_PLACE_HALO = 2 2
export TNS_END_PERCENT = 100

# Hold is repaired to 20 ps, because the checks after routing move by that much.
export HOLD_SLACK_MARGIN = 20

# HOOKS
# The steps that time the layout behind the clock tree take a mode for each corner
# (corner_modes.tcl). The hook before the tree reads it after the reset delays.
export PRE_CTS_TCL = $(LAYOUT_DIR)/reset_tree.tcl
export POST_CTS_TCL = $(LAYOUT_DIR)/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(LAYOUT_DIR)/corner_modes.tcl
export PRE_FINAL_REPORT_TCL = $(LAYOUT_DIR)/corner_modes.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/layout_report.tcl
