# Pre-placement timing of the synthesized netlist at every corner, run by the flow's OpenROAD
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Clocks stay ideal before CTS. The reset tree is not buffered yet, so we leave its recovery
# and removal checks to layout and time data pins only.
set sta_recovery_removal_checks_enabled 0

set report_dir $::env(REPORTS_DIR)
set period [get_property [get_clocks clk] period]

# Size
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isCore]} {
    incr cells
  }
}
set flops [llength [all_registers -cells -edge_triggered]]
if {$cells == 0} {
  error "no standard cell in the synthesized netlist"
}

# Counts per unit. The joined netlist of wf_home keeps each unit as a module, and OpenROAD joins
# the unit's instance name to its cells' names with a slash, while the unit run has already
# flattened everything inside the unit with dots.
set unit_counts [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock] && ![$master isCore]} {
    continue
  }
  set name [$inst getName]
  set unit "(top)"
  if {[regexp {^([^/]+)/} $name -> prefix]} {
    set unit $prefix
  }
  if {![dict exists $unit_counts $unit]} {
    dict set unit_counts $unit {0 0 0}
  }
  lassign [dict get $unit_counts $unit] unit_cells unit_flops unit_macros
  if {[$master isBlock]} {
    incr unit_macros
  } else {
    incr unit_cells
    if {[$master isSequential]} {
      incr unit_flops
    }
  }
  dict set unit_counts $unit [list $unit_cells $unit_flops $unit_macros]
}
set report [open $report_dir/synth_units.txt w]
puts $report [format "%-14s %10s %8s %7s" Instance Cells Flops Macros]
foreach unit [lsort [dict keys $unit_counts]] {
  puts $report [format "%-14s %10d %8d %7d" $unit {*}[dict get $unit_counts $unit]]
}
puts $report [format "%-14s %10d %8d %7d" Total $cells $flops $macros]
close $report

# Slack at each corner
set wns [dict create]
set tns [dict create]
foreach corner $::env(CORNERS) {
  foreach min_max {max min} {
    dict set wns $corner $min_max [sta::worst_slack -$min_max -scene $corner]
    dict set tns $corner $min_max [sta::total_negative_slack -$min_max -scene $corner]
  }
}

# Full paths go to files, the summary to the log
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -group_path_count 10 \
    -fields {fanout input_pin} -digits 1 > $report_dir/synth_sta_setup_$corner.rpt
  report_checks -path_delay min -scenes $corner -group_path_count 10 \
    -fields {fanout input_pin} -digits 1 > $report_dir/synth_sta_hold_$corner.rpt
}

puts ""
puts "Design $::env(DESIGN_NAME) ($::env(DESIGN_NICKNAME)), clock period $period ps"
puts [format "%-26s %d" "Standard cells" $cells]
puts [format "%-26s %d" "Flops" $flops]
puts [format "%-26s %d" "Macros" $macros]
foreach corner $::env(CORNERS) {
  puts [format "%-26s setup %8.1f ps   hold %8.1f ps" "Worst slack $corner" \
    [dict get $wns $corner max] [dict get $wns $corner min]]
  puts [format "%-26s setup %8.1f ps   hold %8.1f ps" "Total negative slack $corner" \
    [dict get $tns $corner max] [dict get $tns $corner min]]
}

foreach limit [list 0 [expr {0.1 * $period}]] {
  set count [llength [find_timing_paths -path_delay max -scenes WC -slack_max $limit \
    -group_path_count 1000000]]
  puts [format "%-26s %d" "WC endpoints < [expr {int($limit)}] ps" $count]
}

puts "\nTen worst setup paths at WC"
report_checks -path_delay max -scenes WC -group_path_count 10 -format summary -digits 1

# Unit runs put budgets on every port, so we also list the paths inside the design
set internal [concat [all_registers -cells] [get_cells -quiet -filter "ref_name =~ fake*" *]]
report_checks -path_delay max -scenes WC -from $internal -to $internal -group_path_count 10 \
  -fields {fanout input_pin} -digits 1 > $report_dir/synth_sta_internal_WC.rpt
puts "\nTen worst setup paths at WC between registers and macros"
report_checks -path_delay max -scenes WC -from $internal -to $internal -group_path_count 10 \
  -format summary -digits 1

puts "\nTen worst hold paths at BC"
report_checks -path_delay min -scenes BC -group_path_count 10 -format summary -digits 1

set failed 0
foreach corner $::env(CORNERS) {
  if {[dict get $wns $corner max] < 0} {
    puts "FAIL: negative setup slack at $corner"
    set failed 1
  }
}
if {!$failed} {
  puts "PASS: no negative setup slack"
}
exit $failed
