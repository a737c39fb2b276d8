# wf_ing_req admission, RetryAck hold, grant cap and turns, and a lane's grants, small configuration
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 38
timeout 900
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang wf_cfg_small_pkg.sv wf_pkg.sv wf_fifo.sv wf_rr_arb.sv wf_ing_crd_ret.sv wf_ing_agent_cnt.sv wf_ing_req.sv wf_ing_req_fv.sv --top wf_ing_req_fv
prep -top wf_ing_req_fv
cutpoint w:*u_queue.out_data w:*u_granted_queue.out_data
prep -top wf_ing_req_fv

[files]
../rtl/cfg/wf_cfg_small_pkg.sv
../rtl/wf_pkg.sv
../rtl/wf_fifo.sv
../rtl/wf_rr_arb.sv
../rtl/wf_ing_crd_ret.sv
../rtl/wf_ing_agent_cnt.sv
../rtl/wf_ing_req.sv
wf_ing_req_fv.sv
