rtl/wf_secded_pkg.sv
rtl/wf_secded_enc.sv
rtl/wf_secded_dec.sv
dv/unit/secded/tb_wf_secded.sv
