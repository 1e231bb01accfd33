# Runs after the flow's final report, on the routed block with its extracted parasitics.

# CORNER SLACK
# The worst endpoint of every path group at each corner, as report_worst_slack takes no corner
set corner_file $::env(REPORTS_DIR)/6_corners.rpt
file delete $corner_file
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set handle [open $corner_file a]
    puts $handle "corner $corner $delay"
    close $handle
    report_checks -path_delay $delay -corner $corner -group_path_count 1 -format end -digits 2 \
      >> $corner_file
  }
}

# Worst hold paths, kept beside the slack figures for review
report_checks -path_delay min -corner BC -group_path_count 10 -format end -digits 2 \
  > $::env(REPORTS_DIR)/6_hold_bc.rpt
report_checks -path_delay max -corner WC -group_path_count 10 -format end -digits 2 \
  > $::env(REPORTS_DIR)/6_setup_wc.rpt

# CORE PORTS
# Latency of clk at the registers, and the worst path into and out of the core ports at each corner.
# The port delays count from the clock at the reference pin of the constraints, so the launch
# clock of an input path and the capture clock of an output path show its latency.
set port_file $::env(REPORTS_DIR)/6_ports.rpt
file delete $port_file
set port_inputs [all_inputs -no_clocks]
set port_outputs [all_outputs]
foreach corner $::env(CORNERS) {
  set handle [open $port_file a]
  puts $handle "corner $corner"
  close $handle
  report_clock_latency -clock clk -corner $corner -digits 2 >> $port_file
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -from $port_inputs -digits 2 >> $port_file
    report_checks -path_delay $delay -corner $corner -to $port_outputs -digits 2 >> $port_file
  }
}

# ROUTING
# A signal net with two or more pins and no wire is unrouted
set unrouted 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
set handle [open $::env(REPORTS_DIR)/6_routing.rpt w]
puts $handle "routed nets $routed"
puts $handle "unrouted nets $unrouted"
close $handle

# CONSTRAINTS
# Ports without a minimum or maximum delay, untimed endpoints and registers without a clock
check_setup -verbose -unconstrained_endpoints -no_input_delay -no_output_delay -no_clock \
  > $::env(REPORTS_DIR)/6_check_setup.rpt
