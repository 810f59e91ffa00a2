# DESIGN
export PLATFORM = asap7
export DESIGN_NAME = cal_nhr_top
export DESIGN_NICKNAME = cal_nhr_top
export FLOW_VARIANT = base

# The layout takes the synthesized netlist at the layout size (4,096 next hops
# and buckets, 2,048 paths), and the flow's own synthesis step only copies it.
export SYNTH_NETLIST_FILES ?= $(abspath $(DESIGN_DIR)/../build)/synth/nhr_small/netlist.v
export SDC_FILE = $(abspath $(DESIGN_DIR))/cal_nhr_top.sdc
export WORK_HOME ?= $(abspath $(DESIGN_DIR)/../build)/pnr-nhr

# MACROS
# The same two-port storage as the engine: 19 fakeram7_2048x39 and 66
# fakeram7_256x34 at the layout size. The halo is the engine's, which keeps
# room for the router in front of the M4 signal pins.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
  $(PLATFORM_DIR)/lef/fakeram7_256x34.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram7_2048x39.lib \
  $(LIB_DIR)/fakeram7_256x34.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 6 2

# CORNERS
# The macro libraries have one corner only, so both corners read the same
# macro timing.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# HOLD REPAIR
# Hold is repaired with 20 ps in hand after the clock tree and after global
# routing, and again on the routed wires (see tools/README.rst). With the
# engine's 60 ps, 45,890 of the 46,006 register ends needed padding, and hold
# repair stopped at its buffer limit with port paths still failing. Port paths
# need the most padding, because the port clock takes one latency for both
# corners (the tree at BC on one side of a check, at WC on the other).
export HOLD_SLACK_MARGIN = 20

# FLOORPLAN
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# REPORTS
export POST_GLOBAL_ROUTE_TCL = $(abspath $(DESIGN_DIR))/pnr_corners_grt.tcl
export POST_DETAIL_ROUTE_TCL = $(abspath $(DESIGN_DIR))/pnr_unrouted.tcl
export POST_FINAL_REPORT_TCL = $(abspath $(DESIGN_DIR))/pnr_corners.tcl
