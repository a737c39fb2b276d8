module wf_fab_egress
  import wf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic     snp_egr_valid,
    input  snp_msg_t snp_egr,
    output logic     egr_snp_ready,
    output logic     home_fab_snp_valid,
    output snp_msg_t home_fab_snp,
    input  logic     fab_home_snp_crd,

    input  logic     trk_egr_rsp_valid,
    input  rsp_msg_t trk_egr_rsp,
    output logic     egr_trk_rsp_ready,
    input  logic     ing_egr_rsp_valid,
    input  rsp_msg_t ing_egr_rsp,
    output logic     egr_ing_rsp_ready,
    output logic     home_fab_rsp_valid,
    output rsp_msg_t home_fab_rsp,
    input  logic     fab_home_rsp_crd,

    input  logic         trk_egr_dat_valid,
    input  dat_rsp_req_t trk_egr_dat,
    output logic         egr_trk_dat_ready,
    output logic         egr_trk_dat_sent_valid,
    output trk_id_t      egr_trk_dat_sent_id,
    output logic         egr_buf_rd_valid,
    output buf_rd_t      egr_buf_rd,
    input  logic         buf_egr_rd_ready,
    input  buf_rdata_t   buf_egr_rdata,
    output logic         home_fab_dat_valid,
    output dat_msg_t     home_fab_dat,
    input  logic         fab_home_dat_crd
);
endmodule
