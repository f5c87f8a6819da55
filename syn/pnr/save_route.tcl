# The flow stops at an unrouted net before it writes the routed design. It is written here first,
# so that the final report still gives the timing and the count of what is left.
if {![design_is_routed]} {
  orfs_write_db $::env(RESULTS_DIR)/5_2_route.odb
}
