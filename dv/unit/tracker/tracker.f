rtl/wf_cfg_pkg.sv
rtl/wf_pkg.sv
rtl/wf_rr_arb.sv
rtl/wf_trk_pick.sv
rtl/wf_trk_sched.sv
rtl/wf_trk_pool.sv
rtl/wf_trk_entry.sv
rtl/wf_tracker.sv
rtl/wf_tracker_chk.sv
rtl/wf_rr_arb_chk.sv
rtl/wf_dir_popcount.sv
rtl/wf_dir_decide.sv
dv/unit/tracker/tb_wf_tracker.sv
