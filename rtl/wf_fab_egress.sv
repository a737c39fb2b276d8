// Fabric egress: outbound SNP, RSP and DAT, each sent only against a fabric credit.
// SNP passes straight through so a registered forward reaches the port in its own cycle. RSP
// takes the tracker and the ingress in turn into an output register, and DAT streams two beats
// per data response from the buffer.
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

  // Bound checker reads the credit levels
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OUT_CRD_W-1:0] snp_crd_count;
  logic [OUT_CRD_W-1:0] rsp_crd_count;
  logic [OUT_CRD_W-1:0] dat_crd_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // SNP
  logic snp_crd_avail;

  wf_credit_cnt #(
      .W(OUT_CRD_W)
  ) u_snp_crd (
      .clk        (clk),
      .rst_n      (rst_n),
      .credit_in  (fab_home_snp_crd),
      .credit_take(home_fab_snp_valid),
      .count      (snp_crd_count),
      .avail      (snp_crd_avail)
  );

  assign egr_snp_ready      = snp_crd_avail;
  assign home_fab_snp_valid = snp_egr_valid && snp_crd_avail;
  assign home_fab_snp       = snp_egr;

  // RSP
  // The credit is taken when a response is loaded into the output register.
  localparam int unsigned RSP_SRC_TRK = 0;
  localparam int unsigned RSP_SRC_ING = 1;

  logic     [1:0] rsp_grant;
  logic           rsp_any;
  logic           rsp_crd_avail;
  logic           rsp_load;
  rsp_msg_t       rsp_pick;
  logic           rsp_valid_q;
  rsp_msg_t       rsp_q;

  wf_credit_cnt #(
      .W(OUT_CRD_W)
  ) u_rsp_crd (
      .clk        (clk),
      .rst_n      (rst_n),
      .credit_in  (fab_home_rsp_crd),
      .credit_take(rsp_load),
      .count      (rsp_crd_count),
      .avail      (rsp_crd_avail)
  );

  wf_rr_arb #(
      .N(2)
  ) u_rsp_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        ({ing_egr_rsp_valid, trk_egr_rsp_valid}),
      .grant      (rsp_grant),
      .grant_valid(rsp_any),
      .advance    (rsp_load)
  );

  assign rsp_load          = rsp_any && rsp_crd_avail;
  assign egr_trk_rsp_ready = rsp_load && rsp_grant[RSP_SRC_TRK];
  assign egr_ing_rsp_ready = rsp_load && rsp_grant[RSP_SRC_ING];

  always_comb begin
    rsp_pick     = rsp_grant[RSP_SRC_ING] ? ing_egr_rsp : trk_egr_rsp;
    rsp_pick.src = HOME_ID;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_load;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_load) begin
      rsp_q <= rsp_pick;
    end
  end

  assign home_fab_rsp_valid = rsp_valid_q;
  assign home_fab_rsp       = rsp_q;

  // DAT
  logic dat_crd_avail;

  wf_credit_cnt #(
      .W(OUT_CRD_W)
  ) u_dat_crd (
      .clk        (clk),
      .rst_n      (rst_n),
      .credit_in  (fab_home_dat_crd),
      .credit_take(home_fab_dat_valid),
      .count      (dat_crd_count),
      .avail      (dat_crd_avail)
  );

  wf_egr_dat u_dat (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .trk_egr_dat_valid     (trk_egr_dat_valid),
      .trk_egr_dat           (trk_egr_dat),
      .egr_trk_dat_ready     (egr_trk_dat_ready),
      .egr_trk_dat_sent_valid(egr_trk_dat_sent_valid),
      .egr_trk_dat_sent_id   (egr_trk_dat_sent_id),
      .egr_buf_rd_valid      (egr_buf_rd_valid),
      .egr_buf_rd            (egr_buf_rd),
      .buf_egr_rd_ready      (buf_egr_rd_ready),
      .buf_egr_rdata         (buf_egr_rdata),
      .dat_crd_avail         (dat_crd_avail),
      .dat_send              (home_fab_dat_valid),
      .home_fab_dat          (home_fab_dat)
  );

endmodule
