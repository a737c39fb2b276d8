rtl/wf_pkg.sv
rtl/wf_secded_pkg.sv
rtl/wf_rst_sync.sv
rtl/wf_fifo.sv
rtl/wf_rr_arb.sv
rtl/wf_credit_cnt.sv
rtl/wf_secded_enc.sv
rtl/wf_secded_dec.sv
rtl/wf_fab_ingress.sv
rtl/wf_fab_egress.sv
rtl/wf_tracker.sv
rtl/wf_dir_pipe.sv
rtl/wf_snoop.sv
rtl/wf_mem_if.sv
rtl/wf_data_buf.sv
rtl/wf_regs.sv
rtl/wf_home.sv
