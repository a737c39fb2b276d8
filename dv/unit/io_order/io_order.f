rtl/wf_cfg_pkg.sv
rtl/wf_pkg.sv
rtl/wf_rf_128x64.sv
rtl/wf_inject_arm.sv
rtl/wf_io_order.sv
rtl/wf_io_order_chk.sv
dv/unit/io_order/tb_wf_io_order.sv
