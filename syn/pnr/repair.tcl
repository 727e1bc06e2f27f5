# Timing repair after the clock tree and after global route, with no cap on the
# buffers it adds. Every output of a unit must hold until a neighbour's late
# capture, which takes several hold buffers per output, and in a unit with many
# outputs for its size that passes the default cap of 20% of the instances.
if {[info commands orfs_repair_timing_helper] eq ""} {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper {args} {
    orfs_repair_timing_helper -max_buffer_percent 100 {*}$args
  }
}
