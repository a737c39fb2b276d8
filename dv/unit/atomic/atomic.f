rtl/wf_cfg_pkg.sv
rtl/wf_pkg.sv
rtl/wf_fifo.sv
rtl/wf_rf_64x64.sv
rtl/wf_inject_arm.sv
rtl/wf_buf_bank.sv
rtl/wf_data_buf.sv
rtl/wf_atm_alu.sv
rtl/wf_atm_buf_port.sv
rtl/wf_atomic.sv
rtl/wf_data_buf_chk.sv
rtl/wf_atomic_chk.sv
rtl/wf_fifo_chk.sv
dv/unit/atomic/tb_wf_atomic.sv
