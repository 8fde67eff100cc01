source [file join [file dirname [info script]] hier_common.tcl]

set top [arx_env ARX_TOP]
arx_read_libraries
# a design without repeated blocks has no model
foreach model [expr {[info exists ::env(ARX_MODELS)] ? $::env(ARX_MODELS) : ""}] {
  read_liberty $model
}
read_verilog [arx_env ARX_NETLIST]
link_design $top
read_sdc [arx_env ARX_SDC]

# the libraries' own limit, applied to the model pins as well
set slew_limit [arx_library_slew_limit]
set_max_transition $slew_limit [current_design]

# block instances, by module
set channel [open [arx_env ARX_INSTANCES]]
set instances {}
foreach line [split [read $channel] "\n"] {
  if {[llength $line] == 2} {
    lassign $line module path
    set cell [get_cells -quiet $path]
    if {[llength $cell] != 1 || [get_property $cell ref_name] ne $module} {
      error "top_timing: $path is not an instance of the model $module"
    }
    dict lappend instances $module $cell
  } elseif {[string trim $line] ne ""} {
    error "top_timing: line not understood: $line"
  }
}
close $channel

# the unit of a cell is the first element of its path, and a cell of the top module counts as the top
proc unit_of {name} {
  set divider [string first / $name]
  if {$divider < 0} {
    return $::top
  }
  return [string range $name 0 [expr {$divider - 1}]]
}

proc pin_slack {pin} {
  set slack [get_property $pin slack_max]
  if {![string is double -strict $slack] || abs($slack) > 1e20} {
    return ""
  }
  return $slack
}

# worst rising and falling slew at every model input, over the instances of its block
set slews {}
set model_pins {}
dict for {module cells} $instances {
  foreach cell $cells {
    foreach pin [get_pins -of_objects $cell] {
      dict set model_pins [get_full_name $pin] $module
      if {[get_property $pin direction] ne "input" || [get_property $pin is_register_clock]} {
        continue
      }
      set port [get_property $pin lib_pin_name]
      foreach edge {rise fall} {
        set slew [get_property $pin slew_max_$edge]
        if {![dict exists $slews $module $port $edge] || $slew > [dict get $slews $module $port $edge]} {
          dict set slews $module $port $edge $slew
        }
      }
    }
  }
}
set slew_dir [arx_env ARX_SLEWS_DIR]
file mkdir $slew_dir
dict for {module ports} $slews {
  set channel [open $slew_dir/$module.tcl w]
  dict for {port edges} $ports {
    dict for {edge slew} $edges {
      # rounded up, so the model is taken at no less than the slew seen here
      set value [format %.1f [expr {ceil($slew * 10.0) / 10.0}]]
      puts $channel "set_input_transition -$edge $value \[get_ports {$port}\]"
    }
  }
  close $channel
}

set report [open [arx_env ARX_REPORT] w]
puts $report "top\t$top"

# Models taken at a slower input slew are pessimistic. One taken at a faster slew would not bound
# the top, so the run fails on it.
set extracted [arx_env ARX_EXTRACTED]
if {$extracted ne "none"} {
  set too_fast 0
  dict for {module ports} $slews {
    set channel [open $extracted/$module.tcl]
    set used {}
    foreach line [split [read $channel] "\n"] {
      if {[regexp {^set_input_transition -(rise|fall) ([0-9.]+) \[get_ports \{(.*)\}\]$} $line -> edge value port]} {
        dict set used $port $edge $value
      }
    }
    close $channel
    dict for {port edges} $ports {
      dict for {edge slew} $edges {
        if {![dict exists $used $port $edge] || $slew > [dict get $used $port $edge] + 0.05} {
          incr too_fast
          puts "top_timing: $module/$port sees a $edge slew of $slew ps at the top, above its model's"
        }
      }
    }
  }
  puts $report "models below the top slew\t$too_fast"
}

# endpoints of the top, and of the paths into the models
set units {}
proc add_endpoint {pin unit} {
  set slack [pin_slack $pin]
  if {$slack eq ""} {
    return
  }
  if {![dict exists $::units $unit]} {
    dict set ::units $unit [list 0 0 $slack $pin]
  }
  lassign [dict get $::units $unit] count failing worst worst_pin
  incr count
  if {$slack < 0} {
    incr failing
  }
  if {$slack < $worst} {
    set worst $slack
    set worst_pin $pin
  }
  dict set ::units $unit [list $count $failing $worst $worst_pin]
}
# a block instantiated at the top is a unit of its own
set model_cells {}
dict for {module cells} $instances {
  foreach cell $cells {
    dict set model_cells [get_full_name $cell] 1
  }
}
foreach pin [all_registers -data_pins] {
  set cell [file dirname [get_full_name $pin]]
  if {[dict exists $model_cells $cell] && [string first / $cell] < 0} {
    add_endpoint $pin $cell
  } else {
    add_endpoint $pin [unit_of $cell]
  }
}
foreach port [all_outputs] {
  add_endpoint $port $top
}
if {[dict size $units] == 0} {
  error "top_timing: no endpoint is constrained"
}

puts $report "unit\tendpoints\tfailing\tworst setup slack\tstartpoint\tendpoint"
puts $report "----"
foreach unit [lsort [dict keys $units]] {
  lassign [dict get $units $unit] count failing worst worst_pin
  # a pin reached from both clocks has a worst path in each path group, the clock and the bound
  set path [lindex [find_timing_paths -path_delay max -to $worst_pin -group_path_count 1 \
                      -sort_by_slack] 0]
  set start [get_full_name [get_property $path startpoint]]
  puts $report [join [list $unit $count $failing [format %.1f $worst] $start \
                        [get_full_name $worst_pin]] "\t"]
}
puts $report "----"

# the worst pins at each block's boundary, for the flat comparison
puts $report "boundary\tmodule\tpin\tdirection\tslack"
puts $report "----"
dict for {module cells} $instances {
  foreach direction {input output} {
    set ranked {}
    foreach cell $cells {
      foreach pin [get_pins -of_objects $cell] {
        if {[get_property $pin direction] ne $direction || [get_property $pin is_register_clock]} {
          continue
        }
        set slack [pin_slack $pin]
        if {$slack ne ""} {
          lappend ranked [list $slack [get_full_name $pin]]
        }
      }
    }
    foreach entry [lrange [lsort -real -index 0 $ranked] 0 1] {
      lassign $entry slack name
      puts $report [join [list boundary $module $name $direction [format %.1f $slack]] "\t"]
    }
  }
}
puts $report "----"

# Latest arrival at the block inputs, and the longest delay after the block outputs, which the
# port budgets of the block runs stand for.
proc pin_arrival {pin} {
  set latest ""
  foreach property {arrival_max_rise arrival_max_fall} {
    set arrival [get_property $pin $property]
    if {[string is double -strict $arrival] && abs($arrival) < 1e20
        && ($latest eq "" || $arrival > $latest)} {
      set latest $arrival
    }
  }
  return $latest
}
set rx_period [get_property [get_clocks rx_clk] period]
puts $report "budget\tmodule\tlatest input arrival\tlongest output delay"
puts $report "----"
dict for {module cells} $instances {
  set arrival_worst 0.0
  set output_worst 0.0
  foreach cell $cells {
    foreach pin [get_pins -of_objects $cell] {
      if {[get_property $pin is_register_clock]} {
        continue
      }
      set arrival [pin_arrival $pin]
      if {$arrival eq ""} {
        continue
      }
      if {[get_property $pin direction] eq "input"} {
        set arrival_worst [expr {max($arrival_worst, $arrival)}]
      } else {
        set slack [pin_slack $pin]
        if {$slack ne ""} {
          set output_worst [expr {max($output_worst, $rx_period - $arrival - $slack)}]
        }
      }
    }
  }
  puts $report [join [list budget $module [format %.1f $arrival_worst] [format %.1f $output_worst]] "\t"]
}
puts $report "----"

# The reset nets are false paths here and are buffered only in layout (ARX_UNBUFFERED_RESET), so
# their slew and load are left to the placed design. Their pins are still listed and counted, apart
# from those of the data nets.
set reset_sources {}
if {[info exists ::env(ARX_UNBUFFERED_RESET)] && $::env(ARX_UNBUFFERED_RESET) eq "1"} {
  foreach port [get_ports -quiet {rst_n rx_rst_n presetn p_rst_n}] {
    dict set reset_sources [get_full_name $port] 1
  }
  foreach cell [get_cells -quiet {u_rx_reset_sync* u_p_reset_sync*}] {
    dict set reset_sources [get_full_name $cell] 1
  }
}

# a net driven by a reset port or synchronizer, directly or through buffers and inverters
proc reset_net {net} {
  for {set depth 0} {$depth < 8} {incr depth} {
    set drivers [sta::net_driver_pins $net]
    if {[llength $drivers] != 1} {
      return 0
    }
    set driver [lindex $drivers 0]
    if {[dict exists $::reset_sources [get_full_name $driver]]} {
      return 1
    }
    set cell [get_cells -quiet -of_objects $driver]
    if {[llength $cell] != 1} {
      return 0
    }
    if {[dict exists $::reset_sources [get_full_name $cell]]} {
      return 1
    }
    set inputs {}
    foreach pin [get_pins -of_objects $cell] {
      if {[get_property $pin direction] eq "input"} {
        lappend inputs $pin
      }
    }
    if {[llength $inputs] != 1} {
      return 0
    }
    set net [get_nets -of_objects [lindex $inputs 0]]
    if {[llength $net] != 1} {
      return 0
    }
  }
  return 0
}

# slew at the model pins, and capacitance of the nets that drive them
puts $report "limit\tkind\tpin\tvalue\tlimit\tnet"
puts $report "----"
set slew_failures 0
set reset_slew_failures 0
dict for {name module} $model_pins {
  set pin [get_pins $name]
  set slew [get_property $pin slew_max]
  if {$slew > $slew_limit} {
    set net [get_nets -of_objects $pin]
    if {[reset_net $net]} {
      incr reset_slew_failures
      set kind reset-slew
    } else {
      incr slew_failures
      set kind slew
    }
    puts $report [join [list limit $kind $name [format %.1f $slew] $slew_limit [get_full_name $net]] "\t"]
  }
}

# capacitance of every driver whose net reaches a model pin
set limits [arx_env ARX_REPORT].limits
report_check_types -max_capacitance -violators > $limits
set channel [open $limits]
set overloaded {}
foreach line [split [read $channel] "\n"] {
  if {[regexp {^(\S+)\s+(-?[0-9.]+)\s+(-?[0-9.]+)\s+(-?[0-9.]+) \(VIOLATED\)$} $line -> name limit value]} {
    dict set overloaded $name [list $value $limit]
  } elseif {[string match *VIOLATED* $line]} {
    error "top_timing: capacitance check line not understood: $line"
  }
}
close $channel
set cap_failures 0
set reset_cap_failures 0
set reported {}
dict for {name module} $model_pins {
  set pin [get_pins $name]
  if {[get_property $pin direction] ne "input"} {
    continue
  }
  set net [get_nets -of_objects $pin]
  foreach driver [sta::net_driver_pins $net] {
    set driver_name [get_full_name $driver]
    if {[dict exists $overloaded $driver_name] && ![dict exists $reported $driver_name]} {
      dict set reported $driver_name 1
      if {[reset_net $net]} {
        incr reset_cap_failures
        set kind reset-capacitance
      } else {
        incr cap_failures
        set kind capacitance
      }
      lassign [dict get $overloaded $driver_name] value limit
      puts $report [join [list limit $kind $driver_name $value $limit [get_full_name $net]] "\t"]
    }
  }
}
puts $report "----"
puts $report "model pins over the slew limit\t$slew_failures"
puts $report "drivers of model pins over the capacitance limit\t$cap_failures"
puts $report "model pins of reset nets over the slew limit\t$reset_slew_failures"
puts $report "drivers of reset nets over the capacitance limit\t$reset_cap_failures"
puts $report "end"
close $report

report_checks -path_delay max -group_path_count 1 -fields {fanout cap slew} \
  >> [arx_env ARX_REPORT]
