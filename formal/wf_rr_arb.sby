# wf_rr_arb grants one requester and serves a waiting one within N grants
[tasks]
prove_n4 prove n4
prove_n5 prove n5
cover_n5 cover n5

[options]
prove: mode prove
cover: mode cover
cover: depth 10
timeout 300

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
n4: read_slang wf_rr_arb.sv wf_rr_arb_fv.sv --top wf_rr_arb_fv -G N=4
n5: read_slang wf_rr_arb.sv wf_rr_arb_fv.sv --top wf_rr_arb_fv -G N=5
prep -top wf_rr_arb_fv

[files]
../rtl/wf_rr_arb.sv
wf_rr_arb_fv.sv
