# Timing and routing of the extracted layout
source $::env(DPL_PNR_DIR)/reports.tcl
report_corner_timing 6_final
report_unrouted 6_final
