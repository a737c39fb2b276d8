rtl/wf_fab_ingress_chk.sv
rtl/wf_fab_egress_chk.sv
rtl/wf_tracker_chk.sv
rtl/wf_dir_pipe_chk.sv
rtl/wf_evict_chk.sv
rtl/wf_snoop_chk.sv
rtl/wf_mem_if_chk.sv
rtl/wf_data_buf_chk.sv
rtl/wf_regs_chk.sv
rtl/wf_atomic_chk.sv
rtl/wf_io_order_chk.sv
rtl/wf_dir_pipe_md_chk.sv
rtl/wf_fifo_chk.sv
rtl/wf_rr_arb_chk.sv
rtl/wf_credit_cnt_chk.sv
rtl/wf_dir_decide_chk.sv
rtl/wf_dir_wq_chk.sv
rtl/wf_trk_pool_chk.sv
rtl/wf_dir_park_chk.sv
