set rx_period 2711
set p_period 10000
set p_pattern {presetn p_rst_n s_apb_* irq}

# rx_clk at the top, clk on a unit
if {[llength [get_ports -quiet rx_clk]] > 0} {
  set rx_port rx_clk
} else {
  set rx_port clk
}
create_clock -name rx_clk -period $rx_period [get_ports $rx_port]

set has_pclk [expr {[llength [get_ports -quiet pclk]] > 0}]
if {$has_pclk} {
  create_clock -name pclk -period $p_period [get_ports pclk]

  # crossings between the domains
  # A shadow set or command payload that a handshake presents to the rx_clk domain passes the
  # setting select and the unit logic behind it before an rx_clk register. The payload changes with
  # its request toggle, and the handshake takes it two rx_clk edges after the first synchronizer flop
  # has caught the toggle, so at least two rx_clk periods later. Every path from pclk to rx_clk is
  # therefore bounded by one rx_clk period of data path, and every path back by one pclk period.
  # The edges of the two clocks have no fixed relation, so the bound ignores clock latency and
  # hold is not checked across the domains, where the handshake and not an edge keeps the data.
  set_max_delay $rx_period -ignore_clock_latency -from [get_clocks pclk] -to [get_clocks rx_clk]
  set_max_delay $p_period -ignore_clock_latency -from [get_clocks rx_clk] -to [get_clocks pclk]
  set_false_path -hold -from [get_clocks pclk] -to [get_clocks rx_clk]
  set_false_path -hold -from [get_clocks rx_clk] -to [get_clocks pclk]
}

# sort data ports by clock domain
proc arx_in_pclk {port pattern} {
  set name [get_full_name $port]
  foreach glob $pattern {
    if {[string match $glob $name]} {
      return 1
    }
  }
  return 0
}

set rx_inputs {}
set p_inputs {}
foreach port [all_inputs -no_clocks] {
  if {$has_pclk && [arx_in_pclk $port $p_pattern]} {
    lappend p_inputs $port
  } else {
    lappend rx_inputs $port
  }
}
set rx_outputs {}
set p_outputs {}
foreach port [all_outputs] {
  if {$has_pclk && [arx_in_pclk $port $p_pattern]} {
    lappend p_outputs $port
  } else {
    lappend rx_outputs $port
  }
}

# port delays, a fifth of the period at most and a twentieth at least
foreach {clock period inputs outputs} [list rx_clk $rx_period $rx_inputs $rx_outputs \
                                         pclk $p_period $p_inputs $p_outputs] {
  if {[llength $inputs] > 0} {
    set_input_delay -max [expr {0.20 * $period}] -clock $clock $inputs
    set_input_delay -min [expr {0.05 * $period}] -clock $clock $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max [expr {0.20 * $period}] -clock $clock $outputs
    set_output_delay -min [expr {0.05 * $period}] -clock $clock $outputs
  }
}

# The reset nets are unbuffered before placement, so a synthesis-only run times the data pins and
# leaves the reset ports to the placed design. At the top the reset reaches the units from the
# last stage of its synchronizer, so paths from the synchronizer registers are left out as well.
if {[info exists ::env(ARX_UNBUFFERED_RESET)] && $::env(ARX_UNBUFFERED_RESET) eq "1"} {
  set reset_ports [get_ports -quiet {rst_n rx_rst_n presetn p_rst_n}]
  if {[llength $reset_ports] > 0} {
    set_false_path -from $reset_ports
  }
  set reset_cells [get_cells -quiet {u_rx_reset_sync* u_p_reset_sync*}]
  if {[llength $reset_cells] > 0} {
    set_false_path -from $reset_cells
  }
}
