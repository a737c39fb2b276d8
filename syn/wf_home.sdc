# Wainfleet-HN timing constraints, ASAP7 units (ps)

set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Fabric, AXI and APB partners are on the same clock; they launch late and capture early
set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max [expr {$clk_period * 0.30}] -clock clk $inputs
set_input_delay -min [expr {$clk_period * 0.05}] -clock clk $inputs
set_output_delay -max [expr {$clk_period * 0.30}] -clock clk [all_outputs]
set_output_delay -min [expr {$clk_period * 0.05}] -clock clk [all_outputs]

# Reset enters the two-flop synchronizer, whose output is the timed reset
set_false_path -from [get_ports rst_n]
set_input_transition 20 $inputs
set_load 2 [all_outputs]
