# Hold repair without the flow's cap on buffers

# The 100 ps of clock uncertainty also applies to hold, so every port path
# and every register-to-register hop with little logic needs padding. The
# flow's own repair stops at a fixed share of new buffers and leaves such
# paths short, so we repeat it here with no cap, inside an incremental global
# route, and write the guides again for the router.
global_route -start_incremental
repair_timing -hold -hold_margin 0 -max_buffer_percent 100 -verbose
detailed_placement
global_route -end_incremental
estimate_parasitics -global_routing
write_guides $::env(RESULTS_DIR)/route.guide
