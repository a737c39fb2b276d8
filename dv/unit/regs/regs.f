rtl/wf_cfg_pkg.sv
rtl/wf_pkg.sv
rtl/wf_ras.sv
rtl/wf_regs.sv
rtl/wf_regs_chk.sv
dv/unit/regs/tb_wf_regs_env.sv
dv/unit/regs/tb_wf_regs.sv
dv/unit/regs/tb_wf_regs_hdr.cpp
