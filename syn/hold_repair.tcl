# Every flop that a port feeds directly needs a hold buffer once the clock tree delays its
# clock (about 200 ps against the 125 ps minimum input delay). The dispatcher has more such
# flops than the resizer's default limit of buffers (20% of the instances), so the limit is
# raised for the repair after clock tree synthesis and after global routing.
if {[info procs grl_flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper grl_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    grl_flow_repair_timing_helper {*}$args -max_buffer_percent $::env(GRL_MAX_BUFFER_PERCENT)
  }
}
