# worst setup paths of the synthesized netlist, one per start and end bus
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# resets are not buffered before placement, so only data pins are timed here
set sta_recovery_removal_checks_enabled 0

# size of the linked design, every hierarchy flattened
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  incr cells
  if {[string match fake* [$master getName]]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts [format "cells %d, of them %d platform macros, area %.0f square microns" $cells $macros $area]

set path_count [expr {[info exists ::env(GRL_PATHS)] ? $::env(GRL_PATHS) : 10}]

foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set worst [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1]
    puts "corner $corner: worst $check slack [format %.1f [get_property $worst slack]] ps"
  }
}

proc print_paths {title path_count args} {
  array set seen {}
  set shown 0
  puts "\n$title"
  puts [format "%8s %6s  %-60s %s" slack levels startpoint endpoint]
  foreach path_end [find_timing_paths -path_delay max -corner WC -sort_by_slack \
      -group_path_count 5000 -endpoint_path_count 1 {*}$args] {
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    set key [regsub -all {\[[0-9]+\]} "$start $end" {[*]}]
    if {[info exists seen($key)]} {
      continue
    }
    set seen($key) 1

    # cells passed, not counting the launching register
    set levels 0
    set points [get_property $path_end points]
    foreach point $points {
      set pin [get_property $point pin]
      if {[get_property $pin direction] == "output" && ![sta::Pin_is_top_level_port $pin]} {
        incr levels
      }
    }
    if {![sta::Pin_is_top_level_port [get_property [lindex $points 0] pin]]} {
      incr levels -1
    }
    puts [format "%8.1f %6d  %-60s %s" [get_property $path_end slack] $levels $start $end]
    if {[incr shown] == $path_count} {
      break
    }
  }
}

print_paths "worst paths at WC" $path_count
# platform macros count as registers
set macros [get_cells -filter "ref_name =~ fake*" *]
set launch [all_registers -clock_pins]
set capture [all_registers -data_pins]
if {[llength $macros] > 0} {
  set launch [concat $launch [get_pins -of_objects $macros -filter "name =~ *clk"]]
  set capture [concat $capture [get_pins -of_objects $macros -filter "direction == input && name !~ *clk"]]
}
print_paths "worst register to register paths at WC" $path_count -from $launch -to $capture
