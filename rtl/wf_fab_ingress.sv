// Fabric ingress: REQ class queues with admission and retry, and the inbound RSP and DAT sinks.
// Request credits go out only once the directory sweep is done and the slice is enabled, while
// RSP and DAT credits go out right after reset because those channels must always drain.
module wf_fab_ingress
  import wf_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input slice_id_t slice_id,
    input logic      dir_ing_init_done,
    input logic      cfg_ing_enable,

    input  logic                     fab_home_req_valid,
    input  req_msg_t                 fab_home_req,
    output logic       [NUM_CLS-1:0] home_fab_req_crd,
    input  logic                     fab_home_rsp_valid,
    input  rsp_msg_t                 fab_home_rsp,
    output logic                     home_fab_rsp_crd,
    input  logic                     fab_home_dat_valid,
    input  dat_msg_t                 fab_home_dat,
    output logic                     home_fab_dat_crd,
    output logic                     home_fab_retry_valid,
    output retry_msg_t               home_fab_retry,
    input  logic                     fab_home_retry_ready,

    output logic                       ing_trk_req_valid,
    output ing_req_t                   ing_trk_req,
    input  logic      [NUM_RPOOLS-1:0] trk_ing_room,
    input  logic      [NUM_RPOOLS-1:0] trk_ing_admit,
    output logic                       ing_trk_retry_valid,
    output req_pool_e                  ing_trk_retry_rpool,
    output logic                       ing_trk_grant_valid,
    output req_pool_e                  ing_trk_grant_rpool,
    output logic                       ing_trk_cancel_valid,
    output req_pool_e                  ing_trk_cancel_rpool,
    output logic                       ing_trk_rsp_valid,
    output rsp_msg_t                   ing_trk_rsp,

    output trk_id_t   ing_datchk_id,
    output agent_id_t ing_datchk_src,
    output logic      ing_datchk_beat,
    input  logic      trk_ing_datchk_ok,
    input  logic [BEATS-1:0] trk_ing_datchk_beats,
    input  line_addr_t trk_ing_datchk_line,
    output trk_id_t   ing_trk_rsp_err_id,
    input  line_addr_t trk_ing_rsp_err_line,
    input  logic      snp_ing_datchk_ok,

    output logic     ing_snp_rsp_valid,
    output rsp_msg_t ing_snp_rsp,

    output logic      ing_buf_wr_valid,
    output buf_wr_t   ing_buf_wr,
    input  logic      buf_ing_wr_ready,
    input  logic [BUF_BANKS-1:0] buf_ing_bank_free,
    output logic      ing_dat_done_valid,
    output dat_done_t ing_dat_done,

    output logic     ing_egr_rsp_valid,
    output rsp_msg_t ing_egr_rsp,
    input  logic     egr_ing_rsp_ready,

    output err_evt_t  ing_ras_err,
    output err_evt_t  ing_rsp_ras_err,
    output err_evt_t  ing_dat_ras_err,
    output perf_vec_t ing_perf
);

  err_evt_t req_err;
  err_evt_t sink_rsp_err;
  err_evt_t sink_dat_err;
  logic     req_accept;
  logic     req_retry;
  logic     req_grant;

  wf_ing_req u_req (
      .clk                 (clk),
      .rst_n               (rst_n),
      .slice_id            (slice_id),
      .crd_enable          (dir_ing_init_done && cfg_ing_enable),
      .fab_home_req_valid  (fab_home_req_valid),
      .fab_home_req        (fab_home_req),
      .home_fab_req_crd    (home_fab_req_crd),
      .home_fab_retry_valid(home_fab_retry_valid),
      .home_fab_retry      (home_fab_retry),
      .fab_home_retry_ready(fab_home_retry_ready),
      .ing_trk_req_valid   (ing_trk_req_valid),
      .ing_trk_req         (ing_trk_req),
      .trk_ing_room        (trk_ing_room),
      .trk_ing_admit       (trk_ing_admit),
      .ing_trk_retry_valid (ing_trk_retry_valid),
      .ing_trk_retry_rpool (ing_trk_retry_rpool),
      .ing_trk_grant_valid (ing_trk_grant_valid),
      .ing_trk_grant_rpool (ing_trk_grant_rpool),
      .ing_trk_cancel_valid(ing_trk_cancel_valid),
      .ing_trk_cancel_rpool(ing_trk_cancel_rpool),
      .ing_egr_rsp_valid   (ing_egr_rsp_valid),
      .ing_egr_rsp         (ing_egr_rsp),
      .egr_ing_rsp_ready   (egr_ing_rsp_ready),
      .req_err             (req_err),
      .req_accept          (req_accept),
      .req_retry           (req_retry),
      .req_grant           (req_grant)
  );

  wf_ing_sink u_sink (
      .clk               (clk),
      .rst_n             (rst_n),
      .fab_home_rsp_valid(fab_home_rsp_valid),
      .fab_home_rsp      (fab_home_rsp),
      .home_fab_rsp_crd  (home_fab_rsp_crd),
      .fab_home_dat_valid(fab_home_dat_valid),
      .fab_home_dat      (fab_home_dat),
      .home_fab_dat_crd  (home_fab_dat_crd),
      .ing_trk_rsp_valid (ing_trk_rsp_valid),
      .ing_trk_rsp       (ing_trk_rsp),
      .ing_snp_rsp_valid (ing_snp_rsp_valid),
      .ing_snp_rsp       (ing_snp_rsp),
      .ing_datchk_id     (ing_datchk_id),
      .ing_datchk_src    (ing_datchk_src),
      .ing_datchk_beat   (ing_datchk_beat),
      .trk_ing_datchk_ok (trk_ing_datchk_ok),
      .trk_ing_datchk_beats(trk_ing_datchk_beats),
      .snp_ing_datchk_ok (snp_ing_datchk_ok),
      .rsp_err_id        (ing_trk_rsp_err_id),
      .rsp_err_line      (trk_ing_rsp_err_line),
      .dat_err_line      (trk_ing_datchk_line),
      .ing_buf_wr_valid  (ing_buf_wr_valid),
      .ing_buf_wr        (ing_buf_wr),
      .buf_ing_wr_ready  (buf_ing_wr_ready),
      .buf_ing_bank_free (buf_ing_bank_free),
      .ing_dat_done_valid(ing_dat_done_valid),
      .ing_dat_done      (ing_dat_done),
      .sink_rsp_err      (sink_rsp_err),
      .sink_dat_err      (sink_dat_err)
  );

  // Error and event outputs, one error source per channel so that errors of one cycle are all
  // logged and counted
  err_evt_t  req_err_q;
  err_evt_t  rsp_err_q;
  err_evt_t  dat_err_q;
  perf_vec_t perf_d;
  perf_vec_t perf_q;

  always_comb begin
    perf_d                    = '0;
    perf_d[PERF_REQ_ACCEPT]   = req_accept;
    perf_d[PERF_REQ_RETRY]    = req_retry;
    perf_d[PERF_CREDIT_GRANT] = req_grant;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_err_q <= '0;
      rsp_err_q <= '0;
      dat_err_q <= '0;
      perf_q    <= '0;
    end else begin
      req_err_q <= req_err;
      rsp_err_q <= sink_rsp_err;
      dat_err_q <= sink_dat_err;
      perf_q    <= perf_d;
    end
  end

  assign ing_ras_err     = req_err_q;
  assign ing_rsp_ras_err = rsp_err_q;
  assign ing_dat_ras_err = dat_err_q;
  assign ing_perf        = perf_q;

endmodule
