# the port paths need hold buffers for the whole clock insertion delay, which
# in units with wide input buses (1,333 endpoints in qh_dma) runs past the
# resizer's default cap of 20% of the instances, so the cap is lifted
rename repair_timing_helper orfs_repair_timing_helper

proc repair_timing_helper { args } {
  orfs_repair_timing_helper {*}$args -max_buffer_percent 100
}
