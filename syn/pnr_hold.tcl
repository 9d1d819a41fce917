# Inputs that go straight to a flop need two or three hold buffers each against the insertion
# delay of the clock tree, more than the resizer's default of 20% of the cells allows on a
# small unit with wide ports, so the allowance is raised for every timing repair after CTS.
if {[info procs orfs_repair_timing_helper] eq ""} {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper {args} {
    orfs_repair_timing_helper -max_buffer_percent 100 {*}$args
  }
}
