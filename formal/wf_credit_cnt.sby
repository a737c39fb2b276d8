# wf_credit_cnt keeps exactly the credits given less those spent
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
timeout 300

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang wf_credit_cnt.sv wf_credit_cnt_fv.sv --top wf_credit_cnt_fv -G W=3
prep -top wf_credit_cnt_fv

[files]
../rtl/wf_credit_cnt.sv
wf_credit_cnt_fv.sv
