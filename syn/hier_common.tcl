proc arx_env {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "$name is not set"
  }
  return $::env($name)
}

proc arx_read_libraries {} {
  foreach library [arx_env ARX_LIBS] {
    read_liberty $library
  }
}

# the tightest default_max_transition of the standard-cell libraries, in ps
proc arx_library_slew_limit {} {
  set limit ""
  foreach library [arx_env ARX_CELL_LIBS] {
    set channel [open $library rb]
    if {[string match *.gz $library]} {
      zlib push gunzip $channel
    }
    set text [read $channel]
    close $channel
    if {![regexp {time_unit\s*:\s*"?1(ps|ns)"?} $text -> unit]} {
      error "no time unit of ps or ns in $library"
    }
    if {[regexp {default_max_transition\s*:\s*([0-9.]+)} $text -> value]} {
      if {$unit eq "ns"} {
        set value [expr {$value * 1000.0}]
      }
      if {$limit eq "" || $value < $limit} {
        set limit $value
      }
    }
  }
  if {$limit eq ""} {
    error "no standard-cell library gives a default_max_transition"
  }
  return $limit
}

proc arx_path_line {label path} {
  if {$path eq ""} {
    return [join [list $label - - -] "\t"]
  }
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  return [join [list $label [format %.1f [get_property $path slack]] $start $end] "\t"]
}

proc arx_worst_path {args} {
  set paths [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack {*}$args]
  if {[llength $paths] == 0} {
    return ""
  }
  set worst [lindex $paths 0]
  foreach path $paths {
    if {[get_property $path slack] < [get_property $worst slack]} {
      set worst $path
    }
  }
  return $worst
}
