# Hold repair buffer limit

# Let repair insert as many buffers as the unit has instances instead of a fifth, because a small
# unit with wide registered ports takes several hold buffers on every input bit at the slow corner
# (rbl_qrs_output needs more than half its instance count)
if {[info procs rbl_flow_repair_timing] eq ""} {
  rename repair_timing rbl_flow_repair_timing
  proc repair_timing {args} {
    rbl_flow_repair_timing -max_buffer_percent 100 {*}$args
  }
}
