# wf_snp_track counts snoop answers for one watched entry, at full size
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 8
timeout 900

[engines]
smtbmc yices

[script]
read_slang wf_cfg_pkg.sv wf_pkg.sv wf_rr_arb.sv wf_snp_track.sv wf_snp_track_fv.sv --top wf_snp_track_fv
prep -top wf_snp_track_fv

[files]
../rtl/wf_cfg_pkg.sv
../rtl/wf_pkg.sv
../rtl/wf_rr_arb.sv
../rtl/wf_snp_track.sv
wf_snp_track_fv.sv
