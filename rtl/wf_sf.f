rtl/wf_cfg_pkg.sv
rtl/wf_pkg.sv
rtl/wf_secded_pkg.sv
rtl/wf_mem_pkg.sv
rtl/wf_rst_sync.sv
rtl/wf_fifo.sv
rtl/wf_rr_arb.sv
rtl/wf_credit_cnt.sv
rtl/wf_secded_enc.sv
rtl/wf_secded_dec.sv
rtl/wf_sram_256x256.sv
rtl/wf_sram_64x256.sv
rtl/wf_rf_64x64.sv
rtl/wf_rf_128x64.sv
rtl/wf_inject_arm.sv
rtl/wf_ing_crd_ret.sv
rtl/wf_ing_agent_cnt.sv
rtl/wf_ing_req.sv
rtl/wf_ing_sink.sv
rtl/wf_fab_ingress.sv
rtl/wf_egr_dat.sv
rtl/wf_fab_egress.sv
rtl/wf_trk_pick.sv
rtl/wf_trk_sched.sv
rtl/wf_trk_pool.sv
rtl/wf_trk_entry.sv
rtl/wf_tracker.sv
rtl/wf_dir_ram.sv
rtl/wf_dir_row_dec.sv
rtl/wf_dir_row_enc.sv
rtl/wf_dir_merge.sv
rtl/wf_dir_match.sv
rtl/wf_dir_row_write.sv
rtl/wf_dir_popcount.sv
rtl/wf_dir_decide.sv
rtl/wf_dir_plru.sv
rtl/wf_dir_wq.sv
rtl/wf_dir_busy.sv
rtl/wf_dir_park.sv
rtl/wf_dir_pipe.sv
rtl/wf_dcache_meta.sv
rtl/wf_dcache_wb.sv
rtl/wf_dir_pipe_md.sv
rtl/wf_evict.sv
rtl/wf_snp_issue.sv
rtl/wf_snp_track.sv
rtl/wf_snoop.sv
rtl/wf_mem_pwt.sv
rtl/wf_mem_rd.sv
rtl/wf_mem_rdata.sv
rtl/wf_mem_wseq.sv
rtl/wf_mem_merge.sv
rtl/wf_mem_if.sv
rtl/wf_buf_bank.sv
rtl/wf_data_buf.sv
rtl/wf_atm_alu.sv
rtl/wf_atm_buf_port.sv
rtl/wf_atomic.sv
rtl/wf_io_order.sv
rtl/wf_ras.sv
rtl/wf_regs.sv
rtl/wf_home.sv
