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

# Per-corner figures and wiring checks after the final report
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/corner_report.tcl
