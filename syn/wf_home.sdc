# Wainfleet-HN timing constraints, ASAP7 units (ps)

set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Fabric, AXI and APB partners are on the same clock; they launch late and capture early
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {$clk_period * 0.30}] -clock clk $inputs
set_input_delay -min [expr {$clk_period * 0.05}] -clock clk $inputs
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
