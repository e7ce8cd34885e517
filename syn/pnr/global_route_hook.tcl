# Timing after global routing
source $::env(DPL_PNR_DIR)/reports.tcl
report_corner_timing 5_global_route
