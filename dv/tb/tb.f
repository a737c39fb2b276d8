+incdir+dv/tb
dv/tb/wf_tb_pkg.sv
dv/tb/wf_tb_ref_model.sv
dv/tb/wf_tb_cov.sv
dv/tb/wf_tb_monitor.sv
dv/tb/wf_tb_fabric.sv
dv/tb/wf_tb_cache_agent.sv
dv/tb/wf_tb_io_agent.sv
dv/tb/wf_tb_axi_mem.sv
dv/tb/wf_tb_bw_counters.sv
dv/tb/wf_tb_apb.sv
dv/tb/wf_tb_cases.sv
dv/tb/wf_tb_race_tests.sv
dv/tb/wf_tb_ras_tests.sv
dv/tb/wf_tb_tests_ext.sv
dv/tb/wf_tb_stream_tests.sv
dv/tb/wf_tb_md_tests.sv
dv/tb/wf_tb_md_install_tests.sv
dv/tb/wf_tb_cover_tests.sv
dv/tb/wf_tb_io_order_tests.sv
dv/tb/wf_tb_tests.sv
dv/tb/wf_tb_admit_tests.sv
dv/tb/tb_top.sv
