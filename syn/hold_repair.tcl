# Every flop that a port feeds directly needs a hold buffer once the clock tree delays its
# clock (about 200 ps against the 125 ps minimum input delay). The dispatcher has more such
# flops than the resizer's default limit of buffers (20% of the instances), so the limit is
# raised for the repair after clock tree synthesis and after global routing.
#
# The resizer ends its hold repair after the first pass in which it backs out a buffer that
# cost setup slack, even with violations left (the code table's repair after clock tree
# synthesis stopped at -117.7 ps), so the hold repair is run again while it gains.
#
# The resizer raises an error when it reaches its buffer limit. That is caught, and the repair
# is run again from there, so the final slack decides, as pnr-report checks it.
if {[info procs grl_flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper grl_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    grl_limited_repair {*}$args
    if {"-setup" ni $args} {
      grl_repeat_hold_repair
    }
  }
}

proc grl_limited_repair {args} {
  set limit $::env(GRL_MAX_BUFFER_PERCENT)
  if {[catch {grl_flow_repair_timing_helper {*}$args -max_buffer_percent $limit} message]} {
    if {![string match "*RSZ-0060*" $message]} {
      error $message
    }
    puts "repair stopped at the buffer limit of $limit% of the instances"
  }
}

proc grl_worst_hold {} {
  return [sta::time_sta_ui [sta::worst_slack_cmd min]]
}

proc grl_repeat_hold_repair {} {
  set worst [grl_worst_hold]
  for {set repeat 1} {$repeat <= 8 && $worst < $::env(HOLD_SLACK_MARGIN)} {incr repeat} {
    grl_limited_repair -hold
    set now [grl_worst_hold]
    puts [format "hold repair %d again: worst hold slack %.1f ps, was %.1f ps" $repeat $now $worst]
    if {$now <= $worst} {
      break
    }
    set worst $now
  }
}
