# DESIGN
export PLATFORM = asap7
export DESIGN_NAME = cal_top
export DESIGN_NICKNAME = cal_top
export FLOW_VARIANT = base

# The layout takes the synthesized netlist at 4,096 ILM entries, and the
# flow's own synthesis step only copies it.
export SYNTH_NETLIST_FILES ?= $(abspath $(DESIGN_DIR)/../build)/synth/top_4096/netlist.v
export SDC_FILE = $(abspath $(DESIGN_DIR))/cal_top.sdc
export WORK_HOME ?= $(abspath $(DESIGN_DIR)/../build)/pnr

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
  $(PLATFORM_DIR)/lef/fakeram7_256x34.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram7_2048x39.lib \
  $(LIB_DIR)/fakeram7_256x34.lib
export GDS_ALLOW_EMPTY = fake.*
# Every macro carries its signal pins on M4 along one long edge. The 6 um
# sideways halo, first set for the register-file macros that this block no
# longer uses, keeps room for the router in front of those pins.
export MACRO_PLACE_HALO = 6 2

# CORNERS
# The macro libraries have one corner only, so both corners read the same
# macro timing.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# HOLD REPAIR
# Hold is repaired after the clock tree and after global routing with 60 ps
# in hand, because detailed routing takes hold slack from paths into the
# macros and to the punt port: 19 ps when repair stopped at zero, and up to
# 57 ps with 30 ps in hand.
export HOLD_SLACK_MARGIN = 60

# FLOORPLAN
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Units laid out alone whose tall macros or 2,600 ports do not fit the die
# that the block's utilization gives them
ifeq ($(DESIGN_NAME),cal_update_engine)
export CORE_UTILIZATION = 15
endif
ifeq ($(DESIGN_NAME),cal_ingress)
export CORE_UTILIZATION = 30
endif

# REPORTS
# Unrouted nets, and the worst paths of each corner after global routing and
# at the end, for the summary of the run
export POST_GLOBAL_ROUTE_TCL = $(abspath $(DESIGN_DIR))/pnr_corners_grt.tcl
export POST_DETAIL_ROUTE_TCL = $(abspath $(DESIGN_DIR))/pnr_unrouted.tcl
export POST_FINAL_REPORT_TCL = $(abspath $(DESIGN_DIR))/pnr_corners.tcl
