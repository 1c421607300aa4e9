# Inputs timed from the clk port need about the clock latency (160 to 300 ps)
# of delay in front of their first flop, and in lh_phy that takes more
# buffers than the resizer's default limit of 20% of the instances. The limit
# is raised here for the repairs after clock tree synthesis and after global
# routing.
rename repair_timing_helper lh_orfs_repair_timing_helper
proc repair_timing_helper { args } {
  lh_orfs_repair_timing_helper -max_buffer_percent $::env(LH_MAX_BUFFER_PERCENT) {*}$args
}
