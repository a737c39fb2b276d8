module wf_snoop
  import wf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        dir_res_valid,
    input dir_result_t dir_res,

    output logic     snp_egr_valid,
    output snp_msg_t snp_egr,
    input  logic     egr_snp_ready,

    input  logic      ing_snp_rsp_valid,
    input  rsp_msg_t  ing_snp_rsp,
    input  trk_id_t   ing_datchk_id,
    input  agent_id_t ing_datchk_src,
    output logic      snp_ing_datchk_ok,
    input  logic      ing_dat_done_valid,
    input  dat_done_t ing_dat_done,

    output logic      snp_trk_done_valid,
    output snp_done_t snp_trk_done,

    output err_evt_t  snp_ras_err,
    output perf_vec_t snp_perf
);
endmodule
