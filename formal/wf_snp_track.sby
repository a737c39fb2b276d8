# wf_snp_track counts snoop answers for one watched entry
[options]
mode prove
depth 3
timeout 600

[engines]
smtbmc yices

[script]
read_slang wf_pkg.sv wf_rr_arb.sv wf_snp_track.sv wf_snp_track_fv.sv --top wf_snp_track_fv
prep -top wf_snp_track_fv

[files]
../rtl/wf_pkg.sv
../rtl/wf_rr_arb.sv
../rtl/wf_snp_track.sv
wf_snp_track_fv.sv
