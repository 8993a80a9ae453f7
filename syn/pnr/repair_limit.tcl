# Hold repair buffer limit

# Let repair insert buffers up to half the instance count instead of a fifth, because a small unit
# with wide ports takes several hold buffers on every input at the slow corner
if {[info procs rbl_flow_repair_timing] eq ""} {
  rename repair_timing rbl_flow_repair_timing
  proc repair_timing {args} {
    rbl_flow_repair_timing -max_buffer_percent 50 {*}$args
  }
}
