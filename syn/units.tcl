# Cell, flop and macro counts per unit of the slice, from the flow's elaborated design
yosys -import
source $::env(SCRIPTS_DIR)/synth_preamble.tcl
read_checkpoint $::env(RESULTS_DIR)/1_1_yosys_canonicalize.rtlil
set top $::env(DESIGN_NAME)
hierarchy -check -top $top

# The flow's netlist is flat, so we map once more with each instance of the top module kept as a block.
# ABC runs without the delay target here, because only the counts are wanted and the timed netlist
# stays the flow's.
set units {}
foreach module [tee -q -s result.string select -list-mod =*] {
  set module [string trimleft $module \\]
  if {[regexp "^(\[^\$\]+)\\\$$top\\.(\[^.\]+)\$" $module -> name instance]} {
    lappend units [list $instance $name $module]
    setattr -mod -set keep_hierarchy 1 $module
  }
}
if {[llength $units] == 0} {
  error "no unit instance found under $top"
}

synth -top $top -flatten -run :fine {*}$::env(SYNTH_ARGS)
synth -top $top -run fine: {*}$::env(SYNTH_ARGS)
dfflibmap {*}$lib_args {*}$lib_dont_use_args
opt
abc {*}$lib_args {*}$lib_dont_use_args
opt_clean -purge

proc count {selection} {
  return [llength [tee -q -s result.string select -list {*}$selection]]
}

set report [open $::env(REPORTS_DIR)/synth_units.txt w]
set line [format "%-14s %-16s %10s %8s %7s" Instance Unit Cells Flops Macros]
puts $line
puts $report $line
set totals {0 0 0}
foreach unit [concat [lsort -index 0 $units] [list [list (top) $top $top]]] {
  lassign $unit instance name module
  set macros [count "$module/t:fake*"]
  set cells [expr {[count "$module/t:*_ASAP7_*"]}]
  set flops [count "$module/t:DFF*_ASAP7_* $module/t:SDF*_ASAP7_*"]
  set line [format "%-14s %-16s %10d %8d %7d" $instance $name $cells $flops $macros]
  puts $line
  puts $report $line
  set totals [list [expr {[lindex $totals 0] + $cells}] [expr {[lindex $totals 1] + $flops}] \
    [expr {[lindex $totals 2] + $macros}]]
}
set line [format "%-14s %-16s %10d %8d %7d" Total "" {*}$totals]
puts $line
puts $report $line
close $report
