// Reset from X on the synthesized wf_fab_egress: every control output known once reset is applied
`timescale 1ns / 100ps

module tb_gate_fab_egress;
  import wf_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned RUN_CYCLES = 64;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  // Handshakes and credits are driven, payloads stay X
  logic         snp_egr_valid;
  snp_msg_t     snp_egr;
  logic         egr_snp_ready;
  logic         home_fab_snp_valid;
  snp_msg_t     home_fab_snp;
  logic         fab_home_snp_crd;
  logic         trk_egr_rsp_valid;
  rsp_msg_t     trk_egr_rsp;
  logic         egr_trk_rsp_ready;
  logic         ing_egr_rsp_valid;
  rsp_msg_t     ing_egr_rsp;
  logic         egr_ing_rsp_ready;
  logic         home_fab_rsp_valid;
  rsp_msg_t     home_fab_rsp;
  logic         fab_home_rsp_crd;
  logic         trk_egr_dat_valid;
  dat_rsp_req_t trk_egr_dat;
  logic         egr_trk_dat_ready;
  logic         egr_trk_dat_sent_valid;
  trk_id_t      egr_trk_dat_sent_id;
  logic         egr_buf_rd_valid;
  buf_rd_t      egr_buf_rd;
  logic         buf_egr_rd_ready;
  buf_rdata_t   buf_egr_rdata;
  logic         home_fab_dat_valid;
  dat_msg_t     home_fab_dat;
  logic         fab_home_dat_crd;

  wf_fab_egress u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .snp_egr_valid         (snp_egr_valid),
      .snp_egr               (snp_egr),
      .egr_snp_ready         (egr_snp_ready),
      .home_fab_snp_valid    (home_fab_snp_valid),
      .home_fab_snp          (home_fab_snp),
      .fab_home_snp_crd      (fab_home_snp_crd),
      .trk_egr_rsp_valid     (trk_egr_rsp_valid),
      .trk_egr_rsp           (trk_egr_rsp),
      .egr_trk_rsp_ready     (egr_trk_rsp_ready),
      .ing_egr_rsp_valid     (ing_egr_rsp_valid),
      .ing_egr_rsp           (ing_egr_rsp),
      .egr_ing_rsp_ready     (egr_ing_rsp_ready),
      .home_fab_rsp_valid    (home_fab_rsp_valid),
      .home_fab_rsp          (home_fab_rsp),
      .fab_home_rsp_crd      (fab_home_rsp_crd),
      .trk_egr_dat_valid     (trk_egr_dat_valid),
      .trk_egr_dat           (trk_egr_dat),
      .egr_trk_dat_ready     (egr_trk_dat_ready),
      .egr_trk_dat_sent_valid(egr_trk_dat_sent_valid),
      .egr_trk_dat_sent_id   (egr_trk_dat_sent_id),
      .egr_buf_rd_valid      (egr_buf_rd_valid),
      .egr_buf_rd            (egr_buf_rd),
      .buf_egr_rd_ready      (buf_egr_rd_ready),
      .buf_egr_rdata         (buf_egr_rdata),
      .home_fab_dat_valid    (home_fab_dat_valid),
      .home_fab_dat          (home_fab_dat),
      .fab_home_dat_crd      (fab_home_dat_crd)
  );

  wire [8:0] control = {
    egr_snp_ready,
    home_fab_snp_valid,
    egr_trk_rsp_ready,
    egr_ing_rsp_ready,
    home_fab_rsp_valid,
    egr_trk_dat_ready,
    egr_trk_dat_sent_valid,
    egr_buf_rd_valid,
    home_fab_dat_valid
  };

  int unsigned errors = 0;
  int unsigned checks = 0;

  task automatic check_control(input string phase);
    checks++;
    if ($isunknown(control)) begin
      errors++;
      $display("FAIL %s at %0t: control outputs %b", phase, $time, control);
    end
  endtask

  initial begin
    rst_n = 1'b0;
    snp_egr_valid = 1'b0;
    trk_egr_rsp_valid = 1'b0;
    ing_egr_rsp_valid = 1'b0;
    trk_egr_dat_valid = 1'b0;
    buf_egr_rd_ready = 1'b0;
    fab_home_snp_crd = 1'b0;
    fab_home_rsp_crd = 1'b0;
    fab_home_dat_crd = 1'b0;
    snp_egr = 'x;
    trk_egr_rsp = 'x;
    ing_egr_rsp = 'x;
    trk_egr_dat = 'x;
    buf_egr_rdata = 'x;

    // Reset is asserted before the first edge, so it clears state on its own
    #0.5;
    check_control("in reset");
    repeat (RESET_CYCLES) @(negedge clk);
    check_control("in reset");
    rst_n = 1'b1;

    // Idle with credits returned, then a read-ready that nothing asked for
    repeat (RUN_CYCLES) begin
      @(negedge clk);
      fab_home_snp_crd = $urandom_range(1);
      fab_home_rsp_crd = $urandom_range(1);
      fab_home_dat_crd = $urandom_range(1);
      buf_egr_rd_ready = $urandom_range(1);
      #0.5;
      check_control("after reset");
    end

    if (errors == 0 && checks > 0) begin
      $display("gate_fab_egress: %0d checks passed", checks);
    end else begin
      $display("gate_fab_egress: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule
