source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
# read_spef without a corner would annotate WC alone and leave BC without wire parasitics
foreach corner {WC BC} {
  read_spef -corner $corner $::env(RESULTS_DIR)/6_final.spef
}

set report [open $::env(REPORTS_DIR)/7_corners.rpt w]
puts $report "design $::env(DESIGN_NAME)"

# cells and area
set block [ord::get_db_block]
set cells 0
set area 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP}} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + [$master getWidth] * [$master getHeight]}]
}
set dbu [$block getDbUnitsPerMicron]
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "area %.2f" [expr {double($area) / $dbu / $dbu}]]

# routed signal nets, a net of one pin needs no wire
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report "routed_nets $routed"
puts $report "unrouted_nets $unrouted"

# every data port needs a minimum and a maximum delay, read back from the constraints as applied
set sdc_copy $::env(OBJECTS_DIR)/7_corners.sdc
write_sdc -no_timestamp $sdc_copy
set delays {}
set sdc [open $sdc_copy]
while {[gets $sdc line] >= 0} {
  if {![regexp {^set_(input|output)_delay .* -(min|max) .*\[get_ports \{(.*)\}\]$} $line -> kind dir names]} {
    continue
  }
  foreach name $names {
    dict set delays $kind/$dir/$name 1
  }
}
close $sdc
file delete $sdc_copy
set missing 0
foreach {kind ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
  set count 0
  foreach port $ports {
    incr count
    foreach dir {min max} {
      if {![dict exists $delays $kind/$dir/[get_full_name $port]]} {
        incr missing
        puts "corners: no $dir $kind delay on [get_full_name $port]"
      }
    }
  }
  puts $report "${kind}_ports $count"
}
puts $report "ports_missing_delay $missing"

# worst slack of each corner
foreach corner {WC BC} {
  puts $report [format "setup_%s %.1f" $corner [sta::worst_slack -corner $corner -max]]
  puts $report [format "hold_%s %.1f" $corner [sta::worst_slack -corner $corner -min]]
}
puts $report "end"
close $report

# worst paths for the reader
foreach corner {WC BC} {
  foreach dir {max min} {
    report_checks -corner $corner -path_delay $dir -format full_clock_expanded \
      > $::env(REPORTS_DIR)/7_corners_${corner}_${dir}.rpt
  }
}
