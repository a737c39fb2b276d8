# Wainfleet-HN timing constraints, ASAP7 units (ps)

set clk_period 2500
set clk_uncertainty 50
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty $clk_uncertainty [get_clocks clk]

# Fabric, AXI and APB partners are on the same clock; they launch late and capture early
set max_delay [expr {$clk_period * 0.30}]
set min_delay [expr {$clk_period * 0.05}]
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $max_delay -clock clk $inputs
set_input_delay -min $min_delay -clock clk $inputs
set_output_delay -max $max_delay -clock clk [all_outputs]
set_output_delay -min $min_delay -clock clk [all_outputs]
set_input_transition 20 $inputs
set_load 2 [all_outputs]

# Unit pins that wf_home wires straight to its own ports, by unit
set slice_inputs {
  wf_fab_ingress {slice_id fab_home_*}
  wf_fab_egress  {fab_home_*}
  wf_mem_if      {axi_home_*}
  wf_regs        {slice_id apb_home_*}
}
set slice_outputs {
  wf_fab_ingress {home_fab_*}
  wf_fab_egress  {home_fab_*}
  wf_mem_if      {home_axi_*}
  wf_regs        {home_apb_* home_irq}
}

proc wf_slice_ports {table direction} {
  set design $::env(DESIGN_NAME)
  set ports {}
  if {![dict exists $table $design]} {
    return $ports
  }
  foreach pattern [dict get $table $design] {
    set matched [get_ports -quiet $pattern]
    if {[llength $matched] == 0} {
      error "$design has no port $pattern"
    }
    foreach port $matched {
      if {[get_property $port direction] ne $direction} {
        error "[get_property $port name] of $design is not an $direction"
      }
    }
    lappend ports {*}$matched
  }
  return $ports
}

# A unit laid out alone takes most inputs from flops of other units on the slice's clock tree,
# which launch one clock insertion delay after the edge. We add that delay to the minimum input
# delay of those pins, because otherwise hold repair buffers every bit against a launch the slice
# never makes. The driving unit must then keep its own outputs at least that late, so their
# minimum output delay is that arrival, negated. Pins wired straight to a slice port keep the
# slice's delays, since the SoC gives no such margin there.
#
# The hold check of an output adds the clock uncertainty to the arrival it asks for, and the
# receiving unit's own check already carries it for the same path. We take it off the output
# delay, so the driver is held to exactly the arrival its receivers assume and not 50 ps more.
if {$::env(DESIGN_NAME) ne "wf_home"} {
  set launch_latency 150
  set unit_arrival [expr {$min_delay + $launch_latency}]
  set_input_delay -min $unit_arrival -clock clk $inputs
  set_output_delay -min [expr {$clk_uncertainty - $unit_arrival}] -clock clk [all_outputs]

  set_input_delay -min $min_delay -clock clk [wf_slice_ports $slice_inputs input]
  set_output_delay -min $min_delay -clock clk [wf_slice_ports $slice_outputs output]
}

# In wf_home, rst_n only clears the two-flop synchronizer, and its assertion is asynchronous by
# design, so we cut it. The release is timed from the synchronizer's output flop. A unit's rst_n
# is that flop's output, so there it keeps the delays above and its recovery and removal checks.
if {$::env(DESIGN_NAME) eq "wf_home"} {
  set_false_path -from [get_ports rst_n]
}
