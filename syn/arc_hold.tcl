if {$::env(ARX_ORDER) eq "flow"} {
  define_corners WC BC
  foreach file $::env(ARX_WC_LIBS) {
    read_liberty -corner WC $file
  }
} else {
  define_corners BC
}
foreach file $::env(ARX_BC_LIBS) {
  read_liberty -corner BC $file
}
read_verilog $::env(ARX_NETLIST)
link_design $::env(ARX_TOP)
read_sdc $::env(ARX_SDC)

# hold slack of every endpoint at the fast corner
set paths [find_timing_paths -path_delay min -corner BC -group_path_count 100000000 \
             -endpoint_path_count 1 -unique_paths_to_endpoint]
if {[llength $paths] == 0} {
  error "arc_hold: no hold path at BC"
}
set report [open $::env(ARX_REPORT) w]
foreach path $paths {
  puts $report [format "%s %.3f" [get_full_name [get_property $path endpoint]] \
                  [get_property $path slack]]
}
puts $report "end"
close $report
