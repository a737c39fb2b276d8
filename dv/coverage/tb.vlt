`verilator_config
// Only the RTL is measured. The testbench keeps its covergroups, which coverage_off leaves alone.
coverage_off -file "dv/*"
