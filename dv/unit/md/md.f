rtl/wf_cfg_pkg.sv
rtl/wf_pkg.sv
rtl/wf_secded_pkg.sv
rtl/wf_mem_pkg.sv
rtl/wf_fifo.sv
rtl/wf_rr_arb.sv
rtl/wf_secded_enc.sv
rtl/wf_secded_dec.sv
rtl/wf_sram_64x256.sv
rtl/wf_trk_pick.sv
rtl/wf_sram_256x256.sv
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
rtl/wf_rf_128x64.sv
rtl/wf_inject_arm.sv
rtl/wf_rf_64x64.sv
rtl/wf_dir_park.sv
rtl/wf_dcache_meta.sv
rtl/wf_dcache_wb.sv
rtl/wf_dir_pipe_md.sv
rtl/wf_mem_pwt.sv
rtl/wf_mem_rd.sv
rtl/wf_mem_rdata.sv
rtl/wf_mem_wseq.sv
rtl/wf_mem_merge.sv
rtl/wf_mem_if.sv
rtl/wf_mem_if_chk.sv
rtl/wf_dir_pipe_md_chk.sv
rtl/wf_fifo_chk.sv
rtl/wf_rr_arb_chk.sv
rtl/wf_dir_decide_chk.sv
rtl/wf_dir_wq_chk.sv
rtl/wf_dir_park_chk.sv
dv/unit/md/tb_wf_md.sv
