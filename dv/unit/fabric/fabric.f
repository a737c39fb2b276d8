rtl/wf_cfg_pkg.sv
rtl/wf_pkg.sv
rtl/wf_fifo.sv
rtl/wf_rr_arb.sv
rtl/wf_credit_cnt.sv
rtl/wf_ing_crd_ret.sv
rtl/wf_ing_agent_cnt.sv
rtl/wf_ing_req.sv
rtl/wf_ing_sink.sv
rtl/wf_fab_ingress.sv
rtl/wf_egr_dat.sv
rtl/wf_fab_egress.sv
rtl/wf_trk_pool.sv
rtl/wf_snp_issue.sv
rtl/wf_snp_track.sv
rtl/wf_snoop.sv
rtl/wf_fab_ingress_chk.sv
rtl/wf_fab_egress_chk.sv
rtl/wf_snoop_chk.sv
rtl/wf_fifo_chk.sv
rtl/wf_rr_arb_chk.sv
rtl/wf_credit_cnt_chk.sv
+incdir+dv/unit/fabric
dv/unit/fabric/tb_wf_fabric.sv
