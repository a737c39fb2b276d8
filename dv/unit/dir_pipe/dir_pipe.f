rtl/wf_cfg_pkg.sv
rtl/wf_pkg.sv
rtl/wf_secded_pkg.sv
rtl/wf_rr_arb.sv
rtl/wf_secded_enc.sv
rtl/wf_secded_dec.sv
rtl/wf_sram_256x256.sv
rtl/wf_sram_64x256.sv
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
rtl/wf_dir_park.sv
rtl/wf_dir_pipe.sv
rtl/wf_evict.sv
rtl/wf_dir_pipe_chk.sv
rtl/wf_evict_chk.sv
rtl/wf_rr_arb_chk.sv
rtl/wf_dir_decide_chk.sv
rtl/wf_dir_wq_chk.sv
rtl/wf_dir_park_chk.sv
dv/unit/dir_pipe/tb_wf_dir_pipe.sv
