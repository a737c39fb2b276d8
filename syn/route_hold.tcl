# Hold repair on extracted parasitics, run by the flow after detailed routing

if {[env_var_exists_and_non_empty DONT_USE_CELLS]} {
  set_dont_use $::env(DONT_USE_CELLS)
}
define_process_corner -ext_model_index 0 X
set block [ord::get_db_block]

# The repair sees the split nets of its own buffers with the parasitics of the net before the
# split, which overstates their delay. In wf_fab_egress the long buffer chains on the outputs to
# other units came back 4 ps short after rerouting, so we extract again after each reroute and
# repeat the repair while any hold check is still negative.
set max_passes $::env(WF_ROUTE_HOLD_PASSES)
for {set pass 1} {$pass <= $max_passes} {incr pass} {
  # Extraction, as in the flow's final report
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  set spef $::env(RESULTS_DIR)/5_2_route_hold.spef
  write_spef $spef
  read_spef $spef
  file delete $spef
  report_worst_slack -min -digits 1

  set worst_hold 0
  foreach corner $::env(CORNERS) {
    set worst_hold [expr {min($worst_hold, [sta::worst_slack -min -scene $corner])}]
  }
  puts "Hold repair pass $pass, worst hold slack [format %.1f $worst_hold] ps"
  if {$pass > 1 && $worst_hold >= 0} {
    break
  }

  # Repair
  array unset routed_insts
  foreach inst [$block getInsts] {
    set routed_insts([$inst getName]) [$inst getPlacementStatus]
  }
  repair_timing -hold -hold_margin $::env(WF_ROUTE_HOLD_MARGIN) -verbose

  set buffers {}
  foreach inst [$block getInsts] {
    if {![info exists routed_insts([$inst getName])]} {
      lappend buffers $inst
    }
  }
  puts "Hold buffers inserted after routing, pass $pass: [llength $buffers]"
  if {[llength $buffers] == 0} {
    break
  }

  # Reroute the buffers' nets
  # Every routed cell stays where it is while the buffers are legalized, and the nets that lost
  # a pin to a buffer drop their old wires, as the flow's antenna repair does after routing. Each
  # buffer pin is connected again inside the incremental window, so that the global router plans
  # its net even when the buffer need not move.
  foreach inst [$block getInsts] {
    set name [$inst getName]
    if {[info exists routed_insts($name)] && $routed_insts($name) eq "PLACED"} {
      $inst setPlacementStatus FIRM
    }
  }

  global_route -start_incremental
  foreach inst $buffers {
    foreach iterm [$inst getITerms] {
      set net [$iterm getNet]
      if {$net eq "NULL" || [$net isSpecial]} {
        continue
      }
      if {[$net getWire] ne "NULL"} {
        odb::dbWire_destroy [$net getWire]
      }
      $iterm disconnect
      $iterm connect $net
    }
  }
  detailed_placement
  check_placement -verbose
  global_route -end_incremental

  foreach inst [$block getInsts] {
    set name [$inst getName]
    if {[info exists routed_insts($name)] && $routed_insts($name) eq "PLACED"} {
      $inst setPlacementStatus PLACED
    }
  }

  detailed_route {*}$::all_args
}
