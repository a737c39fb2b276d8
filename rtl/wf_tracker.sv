module wf_tracker
  import wf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  ing_trk_req_valid,
    input  ing_req_t              ing_trk_req,
    output logic [NUM_RPOOLS-1:0] trk_ing_room,
    input  logic                  ing_trk_grant_valid,
    input  req_pool_e             ing_trk_grant_rpool,
    input  logic                  ing_trk_rsp_valid,
    input  rsp_msg_t              ing_trk_rsp,
    input  trk_id_t               ing_datchk_id,
    input  agent_id_t             ing_datchk_src,
    output logic                  trk_ing_datchk_ok,
    input  logic                  ing_dat_done_valid,
    input  dat_done_t             ing_dat_done,

    output logic        trk_dir_req_valid,
    output dir_lookup_t trk_dir_req,
    input  logic        dir_trk_req_ready,
    input  logic        dir_res_valid,
    input  dir_result_t dir_res,
    output logic        trk_dir_cmpl_valid,
    output trk_id_t     trk_dir_cmpl_id,

    input logic      snp_trk_done_valid,
    input snp_done_t snp_trk_done,

    output logic         trk_mem_rd_valid,
    output mem_rd_req_t  trk_mem_rd,
    input  logic         mem_trk_rd_ready,
    output logic         trk_mem_drop_valid,
    output trk_id_t      trk_mem_drop_id,
    output logic         trk_mem_wr_valid,
    output mem_wr_req_t  trk_mem_wr,
    input  logic         mem_trk_wr_ready,
    input  logic         mem_trk_rdata_valid,
    input  mem_trk_evt_t mem_trk_rdata,
    input  logic         mem_trk_rd_done_valid,
    input  trk_id_t      mem_trk_rd_done_id,
    input  logic         mem_trk_wr_held_valid,
    input  trk_id_t      mem_trk_wr_held_id,
    input  logic         mem_trk_wr_free_valid,
    input  trk_id_t      mem_trk_wr_free_id,

    input logic       evc_trk_kill_valid,
    input line_addr_t evc_trk_kill_line,

    output logic         trk_egr_dat_valid,
    output dat_rsp_req_t trk_egr_dat,
    input  logic         egr_trk_dat_ready,
    input  logic         egr_trk_dat_sent_valid,
    input  trk_id_t      egr_trk_dat_sent_id,
    output logic         trk_egr_rsp_valid,
    output rsp_msg_t     trk_egr_rsp,
    input  logic         egr_trk_rsp_ready,

    output logic [TRK_CNT_W-1:0] trk_ras_active,
    output err_evt_t             trk_ras_err,
    output perf_vec_t            trk_perf
);
endmodule
