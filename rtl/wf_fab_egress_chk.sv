// Assertions for the fabric egress
// The checker reads only the fields it checks, and its disable iff samples the asynchronous
// reset on the clock
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module wf_fab_egress_chk
  import wf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 snp_egr_valid,
    input logic                 egr_snp_ready,
    input logic                 home_fab_snp_valid,
    input logic                 fab_home_snp_crd,
    input logic [OUT_CRD_W-1:0] snp_crd_count,

    input logic                     trk_egr_rsp_valid,
    input rsp_msg_t                 trk_egr_rsp,
    input logic                     egr_trk_rsp_ready,
    input logic                     rsp_load,
    input logic                     home_fab_rsp_valid,
    input rsp_msg_t                 home_fab_rsp,
    input logic                     fab_home_rsp_crd,
    input logic     [OUT_CRD_W-1:0] rsp_crd_count,

    input logic                         trk_egr_dat_valid,
    input dat_rsp_req_t                 trk_egr_dat,
    input logic                         egr_trk_dat_ready,
    input logic                         egr_trk_dat_sent_valid,
    input logic                         egr_buf_rd_valid,
    input buf_rd_t                      egr_buf_rd,
    input logic                         buf_egr_rd_ready,
    input logic                         flit_push,
    input logic                         flit_in_ready,
    input logic                         home_fab_dat_valid,
    input dat_msg_t                     home_fab_dat,
    input logic                         fab_home_dat_crd,
    input logic         [OUT_CRD_W-1:0] dat_crd_count
);

  // Credit counters never wrap
  a_snp_crd_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      home_fab_snp_valid && !fab_home_snp_crd |-> snp_crd_count != '0);
  a_snp_crd_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      fab_home_snp_crd && !home_fab_snp_valid |-> snp_crd_count != '1);
  a_rsp_crd_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_load && !fab_home_rsp_crd |-> rsp_crd_count != '0);
  a_rsp_crd_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      fab_home_rsp_crd && !rsp_load |-> rsp_crd_count != '1);
  a_dat_crd_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      home_fab_dat_valid && !fab_home_dat_crd |-> dat_crd_count != '0);
  a_dat_crd_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      fab_home_dat_crd && !home_fab_dat_valid |-> dat_crd_count != '1);

  // Nothing is sent without a credit, counted here independently of the design's counters
  logic [OUT_CRD_W:0] snp_shadow_q;
  logic [OUT_CRD_W:0] rsp_shadow_q;
  logic [OUT_CRD_W:0] dat_shadow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_shadow_q <= '0;
      rsp_shadow_q <= '0;
      dat_shadow_q <= '0;
    end else begin
      snp_shadow_q <= snp_shadow_q + (OUT_CRD_W + 1)'(fab_home_snp_crd) -
          (OUT_CRD_W + 1)'(home_fab_snp_valid);
      rsp_shadow_q <= rsp_shadow_q + (OUT_CRD_W + 1)'(fab_home_rsp_crd) -
          (OUT_CRD_W + 1)'(home_fab_rsp_valid);
      dat_shadow_q <= dat_shadow_q + (OUT_CRD_W + 1)'(fab_home_dat_crd) -
          (OUT_CRD_W + 1)'(home_fab_dat_valid);
    end
  end

  a_snp_sent_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) home_fab_snp_valid |-> snp_shadow_q != '0);
  a_rsp_sent_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) home_fab_rsp_valid |-> rsp_shadow_q != '0);
  a_dat_sent_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) home_fab_dat_valid |-> dat_shadow_q != '0);

  // SNP is passed through unchanged
  a_snp_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      home_fab_snp_valid == (snp_egr_valid && egr_snp_ready));

  // Messages from the home name the home
  a_rsp_src_home :
  assert property (@(posedge clk) disable iff (!rst_n)
      home_fab_rsp_valid |-> home_fab_rsp.src == HOME_ID);
  a_dat_src_home :
  assert property (@(posedge clk) disable iff (!rst_n)
      home_fab_dat_valid |-> home_fab_dat.src == HOME_ID && home_fab_dat.be == '1);

  // Handshakes with the tracker and the data buffer
  a_trk_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_egr_rsp_valid && !egr_trk_rsp_ready |=> trk_egr_rsp_valid && $stable(
      trk_egr_rsp
  ));
  a_trk_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_egr_dat_valid && !egr_trk_dat_ready |=> trk_egr_dat_valid && $stable(
      trk_egr_dat
  ));
  a_buf_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      egr_buf_rd_valid && !buf_egr_rd_ready |=> egr_buf_rd_valid && $stable(
      egr_buf_rd
  ));

  // Flit queue and completion
  a_flit_q_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) flit_push |-> flit_in_ready);
  a_dat_sent_after_beat1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      egr_trk_dat_sent_valid |-> home_fab_dat_valid && home_fab_dat.beat);

endmodule

bind wf_fab_egress wf_fab_egress_chk u_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .snp_egr_valid         (snp_egr_valid),
    .egr_snp_ready         (egr_snp_ready),
    .home_fab_snp_valid    (home_fab_snp_valid),
    .fab_home_snp_crd      (fab_home_snp_crd),
    .snp_crd_count         (snp_crd_count),
    .trk_egr_rsp_valid     (trk_egr_rsp_valid),
    .trk_egr_rsp           (trk_egr_rsp),
    .egr_trk_rsp_ready     (egr_trk_rsp_ready),
    .rsp_load              (rsp_load),
    .home_fab_rsp_valid    (home_fab_rsp_valid),
    .home_fab_rsp          (home_fab_rsp),
    .fab_home_rsp_crd      (fab_home_rsp_crd),
    .rsp_crd_count         (rsp_crd_count),
    .trk_egr_dat_valid     (trk_egr_dat_valid),
    .trk_egr_dat           (trk_egr_dat),
    .egr_trk_dat_ready     (egr_trk_dat_ready),
    .egr_trk_dat_sent_valid(egr_trk_dat_sent_valid),
    .egr_buf_rd_valid      (egr_buf_rd_valid),
    .egr_buf_rd            (egr_buf_rd),
    .buf_egr_rd_ready      (buf_egr_rd_ready),
    .flit_push             (u_dat.rd_pending_q),
    .flit_in_ready         (u_dat.flit_in_ready),
    .home_fab_dat_valid    (home_fab_dat_valid),
    .home_fab_dat          (home_fab_dat),
    .fab_home_dat_crd      (fab_home_dat_crd),
    .dat_crd_count         (dat_crd_count)
);
