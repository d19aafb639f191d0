# Layout settings shared by both builds

# Floorplan and placement
export CORE_UTILIZATION ?= 50
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Timing repair
# Hold is padded 10 ps past zero because the routed wires add load after the
# last repair of the global route.
export SETUP_SLACK_MARGIN ?= 0
export HOLD_SLACK_MARGIN ?= 10
export TNS_END_PERCENT = 100

# Repair on the extracted wires after detailed route
# Routed wires cost the large build's input paths about 30 ps of setup against
# the global route estimate. Fill and the final extraction move slack by under
# a picosecond, so 5 ps is kept in hand.
export ROUTED_SETUP_MARGIN ?= 5
export ROUTED_HOLD_MARGIN ?= 5

# Per-corner figures and wiring checks after the final report
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/corner_report.tcl
