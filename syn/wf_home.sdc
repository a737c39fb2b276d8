# Wainfleet-HN timing constraints, ASAP7 units (ps)

set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Fabric, AXI and APB partners are on the same clock; they launch late and capture early
#
# A unit laid out alone takes its inputs from flops of other units on the slice's clock tree, so
# its earliest input arrives one clock insertion delay after the edge, not at an ideal edge. We
# add that delay to the minimum input delay of a unit run; otherwise hold repair after clock-tree
# synthesis buffers every input bit against a launch the slice never makes. At wf_home the ports
# face other blocks of the SoC, which give no such margin.
set launch_latency [expr {$::env(DESIGN_NAME) eq "wf_home" ? 0 : 150}]
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {$clk_period * 0.30}] -clock clk $inputs
set_input_delay -min [expr {$clk_period * 0.05 + $launch_latency}] -clock clk $inputs
set_output_delay -max [expr {$clk_period * 0.30}] -clock clk [all_outputs]
set_output_delay -min [expr {$clk_period * 0.05}] -clock clk [all_outputs]
set_input_transition 20 $inputs
set_load 2 [all_outputs]

# In wf_home, rst_n only clears the two-flop synchronizer, and its assertion is asynchronous by
# design, so we cut it. The release is timed from the synchronizer's output flop. A unit's rst_n
# is that flop's output, so there it keeps the delays above and its recovery and removal checks.
if {$::env(DESIGN_NAME) eq "wf_home"} {
  set_false_path -from [get_ports rst_n]
}
