# wf_dir_park replays each set's parked lookups oldest first and loses no wake-up, 16 entries
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 9
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang wf_cfg_small_pkg.sv wf_pkg.sv wf_rr_arb.sv wf_rf_128x64.sv wf_inject_arm.sv wf_dir_park.sv wf_dir_park_fv.sv --top wf_dir_park_fv -U SYNTHESIS --ignore-initial
prep -top wf_dir_park_fv
cutpoint w:u_park.u_rf.rd_data
prep -top wf_dir_park_fv

[files]
../rtl/cfg/wf_cfg_small_pkg.sv
../rtl/wf_pkg.sv
../rtl/wf_rr_arb.sv
../rtl/wf_rf_128x64.sv
../rtl/wf_inject_arm.sv
../rtl/wf_dir_park.sv
wf_dir_park_fv.sv
