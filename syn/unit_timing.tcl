source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# The cells of a kept module are named by their instance path, so the unit of a cell is the first
# element of its path. Cells of the top module, including the small modules flattened into it,
# count as the top.
proc unit_of {name} {
  set divider [string first / $name]
  if {$divider < 0} {
    return $::env(DESIGN_NAME)
  }
  return [string range $name 0 [expr {$divider - 1}]]
}

proc endpoint_slack {pin} {
  set slack [get_property $pin slack_max]
  # unconstrained pins report no slack or a huge one
  if {![string is double -strict $slack] || abs($slack) > 1e20} {
    return ""
  }
  return $slack
}

# cells of every unit
set cells {}
foreach inst [[ord::get_db_block] getInsts] {
  dict incr cells [unit_of [regsub -all {\\(.)} [$inst getName] {\1}]]
}

# worst setup slack of every unit
set register_pins [all_registers -data_pins]
set endpoints [concat $register_pins [all_outputs]]
if {[llength $endpoints] == 0} {
  error "unit_timing: the design has no endpoint"
}
set units {}
set register_count [llength $register_pins]
set index 0
foreach pin $endpoints {
  set slack [endpoint_slack $pin]
  incr index
  if {$slack eq ""} {
    continue
  }
  if {$index <= $register_count} {
    set unit [unit_of [file dirname [get_full_name $pin]]]
  } else {
    set unit $::env(DESIGN_NAME)
  }
  if {![dict exists $units $unit]} {
    dict set units $unit [list 0 0 $slack $pin]
  }
  lassign [dict get $units $unit] count failing worst worst_pin
  incr count
  if {$slack < 0} {
    incr failing
  }
  if {$slack < $worst} {
    set worst $slack
    set worst_pin $pin
  }
  dict set units $unit [list $count $failing $worst $worst_pin]
}
if {[dict size $units] == 0} {
  error "unit_timing: no endpoint is constrained"
}

set report [open $::env(REPORTS_DIR)/synth_units.rpt w]
puts $report "unit\tcells\tendpoints\tfailing\tworst setup slack\tstartpoint\tendpoint"
puts $report "----"
foreach unit [lsort -unique [concat [dict keys $cells] [dict keys $units]]] {
  if {![dict exists $cells $unit]} {
    dict set cells $unit 0
  }
  if {![dict exists $units $unit]} {
    puts $report [join [list $unit [dict get $cells $unit] 0 0 - - -] "\t"]
    continue
  }
  lassign [dict get $units $unit] count failing worst worst_pin
  # a pin reached from both clocks has a worst path in each path group, the clock and the bound
  set path [lindex [find_timing_paths -path_delay max -to $worst_pin -group_path_count 1 \
                      -sort_by_slack] 0]
  set start [get_full_name [get_property $path startpoint]]
  puts $report [join [list $unit [dict get $cells $unit] $count $failing [format %.1f $worst] \
                        $start [get_full_name $worst_pin]] "\t"]
}
puts $report "----"
close $report

# full path of the worst endpoint of every unit with a setup violation
foreach unit [lsort [dict keys $units]] {
  lassign [dict get $units $unit] count failing worst worst_pin
  if {$failing > 0} {
    set report [open $::env(REPORTS_DIR)/synth_units.rpt a]
    puts $report "\nunit $unit"
    close $report
    report_checks -path_delay max -to $worst_pin -fields {fanout cap slew} \
      >> $::env(REPORTS_DIR)/synth_units.rpt
  }
}
