rtl/wf_cfg_pkg.sv
rtl/wf_pkg.sv
rtl/wf_secded_pkg.sv
rtl/wf_mem_pkg.sv
rtl/wf_fifo.sv
rtl/wf_secded_enc.sv
rtl/wf_secded_dec.sv
rtl/wf_rr_arb.sv
rtl/wf_rf_64x64.sv
rtl/wf_rf_128x64.sv
rtl/wf_inject_arm.sv
rtl/wf_buf_bank.sv
rtl/wf_data_buf.sv
rtl/wf_mem_pwt.sv
rtl/wf_mem_rd.sv
rtl/wf_mem_rdata.sv
rtl/wf_mem_wseq.sv
rtl/wf_mem_merge.sv
rtl/wf_mem_if.sv
rtl/wf_data_buf_chk.sv
rtl/wf_mem_if_chk.sv
rtl/wf_fifo_chk.sv
rtl/wf_rr_arb_chk.sv
+incdir+dv/unit/mem_if
dv/unit/mem_if/tb_mem_pkg.sv
dv/unit/mem_if/tb_mem_axi_slave.sv
dv/unit/mem_if/tb_wf_mem_if.sv
