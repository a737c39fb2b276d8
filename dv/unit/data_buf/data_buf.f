rtl/wf_cfg_pkg.sv
rtl/wf_pkg.sv
rtl/wf_rf_64x64.sv
rtl/wf_inject_arm.sv
rtl/wf_buf_bank.sv
rtl/wf_data_buf.sv
rtl/wf_data_buf_chk.sv
dv/unit/data_buf/tb_wf_data_buf.sv
