module wf_dir_pipe
  import wf_pkg::*;
#(
    parameter variant_e VARIANT = VAR_SF
) (
    input logic clk,
    input logic rst_n,

    input  logic        trk_dir_req_valid,
    input  dir_lookup_t trk_dir_req,
    output logic        dir_trk_req_ready,
    input  logic        trk_dir_cmpl_valid,
    input  trk_id_t     trk_dir_cmpl_id,

    output logic        dir_res_valid,
    output dir_result_t dir_res,
    output logic        dir_ing_init_done,

    input logic      mem_dir_meta_valid,
    input mem_meta_t mem_dir_meta,

    input  cfg_t      cfg,
    output err_evt_t  dir_ras_err,
    output perf_vec_t dir_perf
);
endmodule
