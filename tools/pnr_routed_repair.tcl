# REPAIR ON ROUTED WIRES
# Setup and hold are repaired once more on the extracted wires of the routed
# design. The port clock follows the latest register of the whole tree, so the
# clock wires that detailed routing lays move the hold slack of every port
# path, and the flow itself repairs hold only on estimated wires. The repair
# prices most nets roughly and the final extraction prices all of them, so
# 10 ps of hold are kept in hand. Each routing of the repair writes the flow's
# DRC report again, so the report and the router's count stay those of the
# last routing.
set routed_repair_route_args [list \
  -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt \
  -output_maze $::env(RESULTS_DIR)/maze.log \
  -verbose 1]
log_cmd repair_routed_timing \
  -hold_margin 10 \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -route_args $routed_repair_route_args

# The config's own step after detailed routing
source $::env(ROUTED_REPAIR_NEXT_TCL)
