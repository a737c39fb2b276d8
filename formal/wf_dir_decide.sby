# wf_dir_decide keeps the directory legal and exact for every request and entry
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 1
timeout 300

[engines]
smtbmc yices

[script]
read_slang wf_cfg_pkg.sv wf_pkg.sv wf_dir_popcount.sv wf_dir_decide.sv wf_dir_decide_fv.sv --top wf_dir_decide_fv
prep -top wf_dir_decide_fv

[files]
../rtl/wf_cfg_pkg.sv
../rtl/wf_pkg.sv
../rtl/wf_dir_popcount.sv
../rtl/wf_dir_decide.sv
wf_dir_decide_fv.sv
