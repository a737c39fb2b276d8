module wf_fab_ingress
  import wf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input slice_id_t slice_id,
    input logic dir_ing_init_done,
    input logic cfg_ing_enable,

    input  logic                 fab_home_req_valid,
    input  req_msg_t             fab_home_req,
    output logic [NUM_CLS-1:0]   home_fab_req_crd,
    input  logic                 fab_home_rsp_valid,
    input  rsp_msg_t             fab_home_rsp,
    output logic                 home_fab_rsp_crd,
    input  logic                 fab_home_dat_valid,
    input  dat_msg_t             fab_home_dat,
    output logic                 home_fab_dat_crd,
    output logic                 home_fab_retry_valid,
    output retry_msg_t           home_fab_retry,
    input  logic                 fab_home_retry_ready,

    output logic                  ing_trk_req_valid,
    output ing_req_t              ing_trk_req,
    input  logic [NUM_RPOOLS-1:0] trk_ing_room,
    output logic                  ing_trk_grant_valid,
    output req_pool_e             ing_trk_grant_rpool,
    output logic                  ing_trk_rsp_valid,
    output rsp_msg_t              ing_trk_rsp,

    output trk_id_t   ing_datchk_id,
    output agent_id_t ing_datchk_src,
    input  logic      trk_ing_datchk_ok,
    input  logic      snp_ing_datchk_ok,

    output logic     ing_snp_rsp_valid,
    output rsp_msg_t ing_snp_rsp,

    output logic      ing_buf_wr_valid,
    output buf_wr_t   ing_buf_wr,
    input  logic      buf_ing_wr_ready,
    output logic      ing_dat_done_valid,
    output dat_done_t ing_dat_done,

    output logic     ing_egr_rsp_valid,
    output rsp_msg_t ing_egr_rsp,
    input  logic     egr_ing_rsp_ready,

    output err_evt_t  ing_ras_err,
    output perf_vec_t ing_perf
);
endmodule
