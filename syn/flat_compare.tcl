source [file join [file dirname [info script]] hier_common.tcl]

arx_read_libraries
read_verilog [arx_env ARX_NETLIST]
link_design [arx_env ARX_TOP]
read_sdc [arx_env ARX_SDC]

# boundary pins of the model-based run
set channel [open [arx_env ARX_PINS]]
set pins {}
foreach line [split [read $channel] "\n"] {
  set fields [split $line "\t"]
  if {[lindex $fields 0] eq "boundary" && [lindex $fields 1] ne "module"} {
    lappend pins [lrange $fields 1 end]
  }
}
close $channel
if {[llength $pins] == 0} {
  error "flat_compare: no boundary pin in [arx_env ARX_PINS]"
}

set report [open [arx_env ARX_REPORT] w]
puts $report "compare\tmodule\tpin\tdirection\thierarchical slack\tflat slack"
puts $report "----"
foreach entry $pins {
  lassign $entry module name direction slack
  set path [arx_worst_path -through [get_pins $name]]
  if {$path eq ""} {
    error "flat_compare: no path through $name"
  }
  puts $report [join [list compare $module $name $direction $slack \
                        [format %.1f [get_property $path slack]]] "\t"]
}
puts $report "----"
puts $report [arx_path_line worst [arx_worst_path]]
puts $report "end"
close $report
