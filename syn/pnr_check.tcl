# Sign-off check of a routed unit: routing, router DRC, and timing at every corner on extracted parasitics
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 1

set results $::env(RESULTS_DIR)
set reports $::env(REPORTS_DIR)
set failures {}

# Parasitics from the flow's extraction
if {![file exists $results/6_final.spef]} {
  error "no extracted parasitics in $results/6_final.spef"
}
read_spef $results/6_final.spef

# Size
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isCore] && ![string match "*FILLER*" [$master getName]] && \
      ![string match "TAPCELL*" [$master getName]] && ![string match "DECAP*" [$master getName]]} {
    incr cells
  }
}

# Routing: a signal net with two or more terminals must carry wires
set nets 0
set routed 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
if {$routed != $nets || ![design_is_routed]} {
  lappend failures "[expr {$nets - $routed}] of $nets nets unrouted"
}

# Router DRC, as the detailed router left it
set drc 0
set fh [open $reports/5_route_drc.rpt r]
foreach line [split [read $fh] "\n"] {
  if {[string match "violation type:*" [string trim $line]]} {
    incr drc
  }
}
close $fh
if {$drc > 0} {
  lappend failures "$drc router DRC violations"
}

# Constraints: every input has a delay and every endpoint is timed
sta::redirect_string_begin
check_setup -verbose -no_input_delay -unconstrained_endpoints -no_clock
set unconstrained [string trim [sta::redirect_string_end]]
if {$unconstrained ne ""} {
  puts $unconstrained
  lappend failures "ports or endpoints without constraints"
}

# Slack at each corner, recovery and removal included
set period [get_property [get_clocks clk] period]
set lines {}
lappend lines [format "%-28s %s" "Configuration" $::env(WF_CONFIG)]
lappend lines [format "%-28s %d" "Standard cells" $cells]
lappend lines [format "%-28s %d" "Macros" $macros]
lappend lines [format "%-28s %d of %d" "Routed nets" $routed $nets]
lappend lines [format "%-28s %d" "Router DRC violations" $drc]
lappend lines [format "%-28s %.0f ps" "Clock period" $period]
foreach corner $::env(CORNERS) {
  foreach {min_max check} {max setup min hold} {
    set worst [sta::worst_slack -$min_max -scene $corner]
    set total [sta::total_negative_slack -$min_max -scene $corner]
    lappend lines [format "%-28s WNS %8.1f ps   TNS %10.1f ps" "$corner $check" $worst $total]
    if {$worst < 0} {
      lappend failures "negative $check slack at $corner"
    }
    report_checks -path_delay $min_max -scenes $corner -group_path_count 10 \
      -fields {fanout input_pin slew cap} -digits 1 > $reports/pnr_${check}_$corner.rpt
  }
}
report_check_types -max_slew -max_capacitance -violators > $reports/pnr_drv.rpt

if {[llength $failures] == 0} {
  lappend lines "PASS"
} else {
  foreach failure $failures {
    lappend lines "FAIL: $failure"
  }
}
set fh [open $reports/pnr_summary.txt w]
foreach line $lines {
  puts $line
  puts $fh $line
}
close $fh
exit [expr {[llength $failures] > 0}]
