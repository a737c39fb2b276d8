// Snoop engine: sends the forwards and invalidations of every D3 result and the INV_WB of every
// eviction, and collects the snoop responses owed to the home by target. It holds the directory
// pipeline only while its result queues are nearly full, and a forward is registered once so it
// is at the egress the cycle after its result.
module wf_snoop
  import wf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        dir_res_valid,
    input dir_result_t dir_res,
    input logic        evc_snp_valid,
    input evict_req_t  evc_snp,

    output logic     snp_egr_valid,
    output snp_msg_t snp_egr,
    input  logic     egr_snp_ready,

    input  logic      ing_snp_rsp_valid,
    input  rsp_msg_t  ing_snp_rsp,
    input  trk_id_t   ing_datchk_id,
    input  agent_id_t ing_datchk_src,
    input  logic      ing_datchk_beat,
    output logic      snp_ing_datchk_ok,
    input  logic      ing_dat_done_valid,
    input  dat_done_t ing_dat_done,

    output logic      snp_trk_done_valid,
    output snp_done_t snp_trk_done,
    output logic      snp_evc_done_valid,
    output snp_done_t snp_evc_done,
    output logic      snp_dir_stall,

    output trk_id_t    snp_trk_rsp_err_id,
    input  line_addr_t trk_snp_rsp_err_line,
    output trk_id_t    snp_trk_dat_err_id,
    input  line_addr_t trk_snp_dat_err_line,

    output err_evt_t  snp_ras_err,
    output err_evt_t  snp_dat_ras_err,
    output perf_vec_t snp_perf
);

  localparam int unsigned FWD_Q_DEPTH = 16;
  localparam int unsigned EXP_Q_DEPTH = 32;

  logic     fwd_sent;
  logic     inv_sent;
  err_evt_t track_rsp_err;
  err_evt_t track_dat_err;

  wf_snp_issue #(
      .FWD_Q_DEPTH(FWD_Q_DEPTH),
      .EXP_Q_DEPTH(EXP_Q_DEPTH)
  ) u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .dir_res_valid(dir_res_valid),
      .dir_res      (dir_res),
      .evc_snp_valid(evc_snp_valid),
      .evc_snp      (evc_snp),
      .snp_egr_valid(snp_egr_valid),
      .snp_egr      (snp_egr),
      .egr_snp_ready(egr_snp_ready),
      .fwd_sent     (fwd_sent),
      .inv_sent     (inv_sent),
      .issue_stall  (snp_dir_stall)
  );

  wf_snp_track u_track (
      .clk               (clk),
      .rst_n             (rst_n),
      .dir_res_valid     (dir_res_valid),
      .dir_res           (dir_res),
      .evc_snp_valid     (evc_snp_valid),
      .evc_snp           (evc_snp),
      .ing_snp_rsp_valid (ing_snp_rsp_valid),
      .ing_snp_rsp       (ing_snp_rsp),
      .ing_datchk_id     (ing_datchk_id),
      .ing_datchk_src    (ing_datchk_src),
      .ing_datchk_beat   (ing_datchk_beat),
      .snp_ing_datchk_ok (snp_ing_datchk_ok),
      .ing_dat_done_valid(ing_dat_done_valid),
      .ing_dat_done      (ing_dat_done),
      .snp_trk_done_valid(snp_trk_done_valid),
      .snp_trk_done      (snp_trk_done),
      .snp_evc_done_valid(snp_evc_done_valid),
      .snp_evc_done      (snp_evc_done),
      .track_rsp_err     (track_rsp_err),
      .track_dat_err     (track_dat_err)
  );

  // Error and event outputs
  // The tracker holds the line of every entry, so an error takes its line from there, or 0
  // when the entry is free.
  perf_vec_t perf_d;
  perf_vec_t perf_q;
  err_evt_t  rsp_err_d;
  err_evt_t  dat_err_d;
  err_evt_t  rsp_err_q;
  err_evt_t  dat_err_q;

  assign snp_trk_rsp_err_id = ing_snp_rsp.txn[TRK_ID_W-1:0];
  assign snp_trk_dat_err_id = ing_dat_done.trk_id;

  always_comb begin
    perf_d               = '0;
    perf_d[PERF_SNP_FWD] = fwd_sent;
    perf_d[PERF_SNP_INV] = inv_sent;

    rsp_err_d            = track_rsp_err;
    rsp_err_d.line_addr  = trk_snp_rsp_err_line;
    dat_err_d            = track_dat_err;
    dat_err_d.line_addr  = trk_snp_dat_err_line;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_err_q <= '0;
      dat_err_q <= '0;
      perf_q    <= '0;
    end else begin
      rsp_err_q <= rsp_err_d;
      dat_err_q <= dat_err_d;
      perf_q    <= perf_d;
    end
  end

  assign snp_ras_err     = rsp_err_q;
  assign snp_dat_ras_err = dat_err_q;
  assign snp_perf        = perf_q;

endmodule
