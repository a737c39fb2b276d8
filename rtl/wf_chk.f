rtl/wf_fab_ingress_chk.sv
rtl/wf_fab_egress_chk.sv
rtl/wf_tracker_chk.sv
rtl/wf_dir_pipe_chk.sv
rtl/wf_evict_chk.sv
rtl/wf_snoop_chk.sv
rtl/wf_mem_if_chk.sv
rtl/wf_data_buf_chk.sv
rtl/wf_regs_chk.sv
