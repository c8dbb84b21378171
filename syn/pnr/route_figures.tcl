# routing figures for the pass check, appended to the figures of the final stage
set figures [open $::env(REPORTS_DIR)/pcr_route_figures.txt w]
puts $figures "router_drc [detailed_route_num_drvs]"
puts $figures "routed [design_is_routed]"
close $figures
