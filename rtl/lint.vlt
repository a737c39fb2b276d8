`verilator_config
// The package carries every shared width and code of both variants, so each unit uses only part of it
lint_off -rule UNUSEDPARAM -file "*rtl/wf_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/wf_secded_pkg.sv"
// Address helpers take a whole line address and use only the bits of their own field
lint_off -rule UNUSEDSIGNAL -file "*rtl/wf_pkg.sv"
// The synchronizer's last flop is the asynchronous reset of every other flop, which is its purpose
lint_off -rule SYNCASYNCNET -file "*rtl/wf_rst_sync.sv"
// A small configuration's file holds the one configuration package under its usual name
lint_off -rule DECLFILENAME -file "*rtl/cfg/wf_cfg_*_pkg.sv"
