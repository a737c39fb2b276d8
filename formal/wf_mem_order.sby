# wf_mem_if holds a read behind every write and placeholder of its line older than the read
[tasks]
prove_sf prove
prove_md prove
cover_sf cover
cover_md cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 22
timeout 1800
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
prove_sf: read_slang wf_cfg_small_pkg.sv wf_pkg.sv wf_secded_pkg.sv wf_mem_pkg.sv wf_fifo.sv wf_secded_enc.sv wf_secded_dec.sv wf_rr_arb.sv wf_rf_64x64.sv wf_rf_128x64.sv wf_inject_arm.sv wf_mem_pwt.sv wf_mem_rd.sv wf_mem_rdata.sv wf_mem_wseq.sv wf_mem_merge.sv wf_mem_if.sv wf_mem_order_fv.sv --top wf_mem_order_fv -G VARIANT=wf_pkg::VAR_SF -U SYNTHESIS --ignore-initial
cover_sf: read_slang wf_cfg_small_pkg.sv wf_pkg.sv wf_secded_pkg.sv wf_mem_pkg.sv wf_fifo.sv wf_secded_enc.sv wf_secded_dec.sv wf_rr_arb.sv wf_rf_64x64.sv wf_rf_128x64.sv wf_inject_arm.sv wf_mem_pwt.sv wf_mem_rd.sv wf_mem_rdata.sv wf_mem_wseq.sv wf_mem_merge.sv wf_mem_if.sv wf_mem_order_fv.sv --top wf_mem_order_fv -G VARIANT=wf_pkg::VAR_SF -U SYNTHESIS --ignore-initial -G NARROW=1
prove_md: read_slang wf_cfg_small_pkg.sv wf_pkg.sv wf_secded_pkg.sv wf_mem_pkg.sv wf_fifo.sv wf_secded_enc.sv wf_secded_dec.sv wf_rr_arb.sv wf_rf_64x64.sv wf_rf_128x64.sv wf_inject_arm.sv wf_mem_pwt.sv wf_mem_rd.sv wf_mem_rdata.sv wf_mem_wseq.sv wf_mem_merge.sv wf_mem_if.sv wf_mem_order_fv.sv --top wf_mem_order_fv -G VARIANT=wf_pkg::VAR_MD -U SYNTHESIS --ignore-initial
cover_md: read_slang wf_cfg_small_pkg.sv wf_pkg.sv wf_secded_pkg.sv wf_mem_pkg.sv wf_fifo.sv wf_secded_enc.sv wf_secded_dec.sv wf_rr_arb.sv wf_rf_64x64.sv wf_rf_128x64.sv wf_inject_arm.sv wf_mem_pwt.sv wf_mem_rd.sv wf_mem_rdata.sv wf_mem_wseq.sv wf_mem_merge.sv wf_mem_if.sv wf_mem_order_fv.sv --top wf_mem_order_fv -G VARIANT=wf_pkg::VAR_MD -U SYNTHESIS --ignore-initial -G NARROW=1
prep -top wf_mem_order_fv
cutpoint w:u_mem.wseq_done w:u_mem.wseq_wq w:u_mem.merge_done_valid w:u_mem.merge_done_idx w:u_mem.merge_room_two
cutpoint w:u_mem.r_fire w:u_mem.r_slot w:u_mem.r_err w:u_mem.head_slot w:u_mem.head_done
prep -top wf_mem_order_fv

[files]
../rtl/cfg/wf_cfg_small_pkg.sv
../rtl/wf_pkg.sv
../rtl/wf_secded_pkg.sv
../rtl/wf_mem_pkg.sv
../rtl/wf_fifo.sv
../rtl/wf_secded_enc.sv
../rtl/wf_secded_dec.sv
../rtl/wf_rr_arb.sv
../rtl/wf_rf_64x64.sv
../rtl/wf_rf_128x64.sv
../rtl/wf_inject_arm.sv
../rtl/wf_mem_pwt.sv
../rtl/wf_mem_rd.sv
../rtl/wf_mem_rdata.sv
../rtl/wf_mem_wseq.sv
../rtl/wf_mem_merge.sv
../rtl/wf_mem_if.sv
wf_mem_order_fv.sv
