# wf_trk_pool room and admission by unclaimed entries and the grants a pool can make, 16 entries
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 16
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang wf_cfg_small_pkg.sv wf_pkg.sv wf_trk_pool.sv wf_trk_pool_fv.sv --top wf_trk_pool_fv
prep -top wf_trk_pool_fv

[files]
../rtl/cfg/wf_cfg_small_pkg.sv
../rtl/wf_pkg.sv
../rtl/wf_trk_pool.sv
wf_trk_pool_fv.sv
