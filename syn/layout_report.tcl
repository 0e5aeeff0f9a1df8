# figures of a finished layout, one "name value" line each, into layout.txt
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# after clock tree synthesis and repair the reset nets are buffered, so they are timed too
set sta_recovery_removal_checks_enabled 1

set out [open $::env(REPORTS_DIR)/layout.txt w]

# size, without fill, tap and other physical-only cells
set physical [find_physical_only_masters]
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical [$master getName]] >= 0} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "area %.1f" $area]

# worst slack of every check, recovery and removal included, over all path groups
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set worst ""
    foreach path_end [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1] {
      if {$worst == "" || [get_property $path_end slack] < [get_property $worst slack]} {
        set worst $path_end
      }
    }
    if {$worst == ""} {
      error "no $check path at corner $corner"
    }
    set name [string tolower $corner]_$check
    puts $out [format "%s %.3f" $name [get_property $worst slack]]
    puts $out "${name}_path [get_full_name [get_property $worst startpoint]] to [get_full_name [get_property $worst endpoint]]"
  }
}

# signal nets of two or more pins without a wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted $unrouted"
close $out
