lassign $argv build out_dir threads stages_dir
if {$build ni {large small} || $out_dir eq ""} {
  error "usage: gatesyn tools/synth.tcl large|small OUT_DIR \[THREADS\] \[STAGES_DIR\]"
}
if {$threads eq ""} {
  set threads 4
}
if {![info exists ::env(FLOW_HOME)]} {
  error "FLOW_HOME must name the OpenROAD-flow-scripts flow folder"
}
file mkdir $out_dir $out_dir/paths

# LIBRARIES
# Slow corner, RVT cells. The macros come last, because the first library sets the time unit.
# Their Liberty views have a single typical corner.
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set cell_libs {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
}
set macros {fakeram7_2048x39 fakeram7_256x32 fakeregfile_64x64}

foreach lib $cell_libs {
  read_liberty $lib_dir/$lib
}
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}

# The platform's own list of cells kept out of the design
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $platform/lef/$macro.lef
}
flow_source $platform/setRC.tcl
set_thread_count $threads

# SOURCES
proc expand_list {path} {
  set files {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[lindex $line 0] in {-f -F}} {
      lappend files {*}[expand_list [lindex $line 1]]
    } else {
      lappend files $line
    }
  }
  close $handle
  return $files
}

# TMB_RAM_MACROS makes the RAM wrappers build arrays over 4,096 bits from the macros
read_rtl -top tmb_top -define TMB_RAM_MACROS -ignore_assertions {*}[expand_list rtl/tmb_$build.f]
set_reset_inputs {rst_n trst_n}
read_sdc syn/tmb_top.sdc

# SYNTHESIS
# The inner stages only guide the equivalence check, the netlist is the same without them
if {$stages_dir eq ""} {
  synthesize
} else {
  synthesize -stages $stages_dir
}
write_netlist $out_dir/tmb_top.v
if {$stages_dir ne ""} {
  write_reference -findings $out_dir/reference_findings.txt $out_dir/reference.v
}
report_results > $out_dir/results.txt
report_estimate > $out_dir/estimate.txt
report_cell_usage > $out_dir/cells.txt
report_check_types > $out_dir/design_rules.txt
report_checks -path_count 200 -format end > $out_dir/endpoints.txt

# UNITS
# Every endpoint belongs to the unit whose instance path it lies in. The rest is glue in tmb_top
# and tmb_node.
set units {
  framer       {^(parallel|tap)_framer\.}
  inject       {^inject\.}
  merge        {^merge\.}
  egress       {^egress\.}
  root_ctrl    {^root_ctrl\.}
  power_sched  {^power_sched\.}
  repair_ctrl  {^repair_ctrl\.}
  tap          {^tap\.}
  tap_bridge   {^tap_bridge\.}
  ring_router  {^g_node\[[0-9]+\]\.node\.router\.}
  node_ctrl    {^g_node\[[0-9]+\]\.node\.ctrl\.}
  fail_capture {^g_node\[[0-9]+\]\.node\.fail_capture\.}
  march_seq    {^g_node\[[0-9]+\]\.node\.g_slice\[[0-9]+\]\.sequencer\.}
  mem_wrap     {^g_node\[[0-9]+\]\.node\.g_slice\[[0-9]+\]\.wrapper\.}
  glue         {.}
}

# Register data pins and macro inputs are the setup endpoints
set endpoints [all_registers -data_pins]
set macro_cells [get_cells -filter "ref_name =~ fake*"]
foreach cell $macro_cells {
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    if {![get_property $pin is_clock]} {
      lappend endpoints $pin
    }
  }
}

foreach {unit pattern} $units {
  set unit_pins($unit) {}
  set unit_failing($unit) 0
  set unit_worst($unit) 1e30
  set unit_worst_pin($unit) ""
}
foreach pin $endpoints {
  set name [get_full_name $pin]
  set slack [get_property $pin slack_max]
  foreach {unit pattern} $units {
    if {[regexp $pattern $name]} {
      lappend unit_pins($unit) $pin
      if {$slack < 0} {
        incr unit_failing($unit)
      }
      if {$slack < $unit_worst($unit)} {
        set unit_worst($unit) $slack
        set unit_worst_pin($unit) $pin
      }
      break
    }
  }
}

# Logic depth is the number of cells after the launching register or port
proc path_summary {file} {
  set handle [open $file]
  set text [read $handle]
  close $handle
  set cells [regexp -all -line {^\s+\S+\s+\S+ [v^]\s.*->} $text]
  set start "-"
  set end "-"
  regexp -line {^Startpoint ([^,[:space:]]+)} $text -> start
  regexp -line {^Endpoint ([^,[:space:]]+)} $text -> end
  return [list [expr {max($cells - 1, 0)}] $start $end]
}

set summary [open $out_dir/units.txt w]
puts $summary [format "%-13s %9s %8s %10s %6s  %s" unit endpoints failing "slack ps" depth \
  "worst path (start -> end)"]
foreach {unit pattern} $units {
  set count [llength $unit_pins($unit)]
  set file $out_dir/paths/$unit.txt
  if {$count == 0 || $unit_worst($unit) >= 1e29} {
    puts $summary [format "%-13s %9d %8d %10s %6s  %s" $unit $count 0 none - "no timed endpoint"]
    continue
  }
  report_checks -to $unit_worst_pin($unit) -digits 1 > $file
  report_checks -to $unit_pins($unit) -path_count 20 -format end -digits 1 >> $file
  lassign [path_summary $file] depth start end
  puts $summary [format "%-13s %9d %8d %10.1f %6d  %s -> %s" $unit $count $unit_failing($unit) \
    $unit_worst($unit) $depth $start $end]
}

# BUILD FIGURES
set handle [open $out_dir/results.txt]
set results [read $handle]
close $handle
set cell_count "-"
set register_count "-"
set area "-"
regexp -line {^cells (\S+)} $results -> cell_count
regexp -line {^registers (\S+)} $results -> register_count
regexp -line {^area (\S+)} $results -> area
set macro_count [llength $macro_cells]
set worst [worst_slack]

puts $summary ""
puts $summary "build $build: $cell_count cells, $register_count registers, $macro_count macros,\
  area $area um2"
puts $summary "worst setup slack [format %.1f $worst] ps, total negative slack\
  [format %.1f [total_negative_slack]] ps, by ideal clocks and fan-out wires"
if {$worst < 0} {
  puts $summary "setup: MISSED at [get_property [get_clocks clk] period] ps"
} else {
  puts $summary "setup: met at [get_property [get_clocks clk] period] ps"
}
close $summary
