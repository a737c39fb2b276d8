# wf_dir_wq drains each set in order and bypasses its newest row, at the depth the pipelines use
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 10
timeout 600

[engines]
smtbmc yices

[script]
read_slang wf_cfg_pkg.sv wf_pkg.sv wf_dir_wq.sv wf_dir_wq_fv.sv --top wf_dir_wq_fv -G DEPTH=4
prep -top wf_dir_wq_fv

[files]
../rtl/wf_cfg_pkg.sv
../rtl/wf_pkg.sv
../rtl/wf_dir_wq.sv
wf_dir_wq_fv.sv
