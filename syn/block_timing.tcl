source [file join [file dirname [info script]] hier_common.tcl]

set block [arx_env ARX_BLOCK]
arx_read_libraries
read_verilog [arx_env ARX_NETLIST]
link_design $block
read_sdc [arx_env ARX_SDC]

# Inputs are driven at the slowest rising and falling slews that any instance of the block sees at
# the top. The model's input margins are scalars taken at these slews, so they must not be below
# the top's.
set slews [arx_env ARX_SLEWS]
set slew_max none
if {$slews ne "none"} {
  set channel [open $slews]
  foreach line [split [read $channel] "\n"] {
    if {[regexp {^set_input_transition -(rise|fall) ([0-9.]+) } $line -> edge value]} {
      eval $line
      if {$slew_max eq "none" || $value > $slew_max} {
        set slew_max $value
      }
    } elseif {[string trim $line] ne ""} {
      error "line of $slews not understood: $line"
    }
  }
  close $channel
}

# The first pass only gives the top its pin loads and output drives, from which the top finds the
# slews at the block inputs. Cutting the paths from the inputs skips the search from each input,
# which is most of the time of a model.
if {$slews eq "none"} {
  set_false_path -from [all_inputs -no_clocks]
  write_timing_model -library_name ${block}_loads -cell_name $block [arx_env ARX_MODEL]
  set report [open [arx_env ARX_REPORT] w]
  puts $report "block\t$block"
  puts $report "loads only"
  puts $report "end"
  close $report
} else {
  set report [open [arx_env ARX_REPORT] w]
  puts $report "block\t$block"
  puts $report "input slew\t$slew_max"

  # paths between the block's own registers, which the top does not see
  puts $report [arx_path_line internal \
                  [arx_worst_path -from [all_registers] -to [all_registers -data_pins]]]

  # boundary paths against the port budget
  puts $report [arx_path_line inputs [arx_worst_path -from [all_inputs -no_clocks]]]
  puts $report [arx_path_line outputs [arx_worst_path -to [all_outputs]]]
  puts $report "end"
  close $report

  report_checks -path_delay max -from [all_registers] -to [all_registers -data_pins] \
    -fields {fanout cap slew} >> [arx_env ARX_REPORT]

  write_timing_model -library_name ${block}_model -cell_name $block [arx_env ARX_MODEL]
}
