// Memory interface and data buffer unit testbench. The tracker side is a model with its own
// reference memory, the AXI side a random memory, and a second data buffer runs alone against
// a reference array. An MD instance of the memory interface checks the committed state. Expected values come only from these models.
module tb_wf_mem_if;
  import wf_pkg::*;
  import tb_mem_pkg::*;

  typedef logic [LINE_ADDR_W:0] beat_key_t;

  logic                            clk;
  logic                            rst_n;
  longint                          cyc;
  int                              passed;
  int                              failed;

  // Memory interface and its buffer
  logic                            trk_mem_rd_valid;
  mem_rd_req_t                     trk_mem_rd;
  logic                            mem_trk_rd_ready;
  logic                            trk_mem_drop_valid;
  trk_id_t                         trk_mem_drop_id;
  logic                            trk_mem_wr_valid;
  mem_wr_req_t                     trk_mem_wr;
  logic                            mem_trk_wr_ready;
  logic                            mem_trk_rdata_valid;
  mem_trk_evt_t                    mem_trk_rdata;
  logic                            mem_trk_rd_done_valid;
  trk_id_t                         mem_trk_rd_done_id;
  logic                            mem_trk_wr_held_valid;
  trk_id_t                         mem_trk_wr_held_id;
  logic                            mem_trk_wr_free_valid;
  trk_id_t                         mem_trk_wr_free_id;
  logic                            mem_dir_meta_valid;
  mem_meta_t                       mem_dir_meta;
  logic                            evc_mem_hold_valid;
  line_addr_t                      evc_mem_hold_line;
  logic                            evc_mem_cancel_valid;
  line_addr_t                      evc_mem_cancel_line;
  logic                            mem_buf_wr_valid;
  buf_wr_t                         mem_buf_wr;
  logic                            buf_mem_wr_ready;
  logic                            mem_buf_rd_valid;
  buf_rd_t                         mem_buf_rd;
  logic                            buf_mem_rd_ready;
  buf_rdata_t                      buf_mem_rdata;
  logic                            ing_buf_wr_valid;
  buf_wr_t                         ing_buf_wr;
  logic                            buf_ing_wr_ready;
  logic                            egr_buf_rd_valid;
  buf_rd_t                         egr_buf_rd;
  logic                            buf_egr_rd_ready;
  buf_rdata_t                      buf_egr_rdata;
  err_evt_t                        mem_ras_err;
  err_evt_t                        mem_wr_ras_err;
  logic                            inject_wq_be = 1'b0;
  err_evt_t                        mem_wq_ras_err;
  err_evt_t                        mem_commit_ras_err;
  logic                            inject_pwt_meta = 1'b0;
  err_evt_t                        mem_pwt_ras_err;
  perf_vec_t                       mem_perf;
  err_evt_t                        buf_ras_err;

  logic                            arvalid;
  logic                            arready;
  logic         [    AXI_ID_W-1:0] arid;
  logic         [  AXI_ADDR_W-1:0] araddr;
  logic         [             7:0] arlen;
  logic         [             2:0] arsize;
  logic         [             1:0] arburst;
  logic         [             3:0] arcache;
  logic         [             2:0] arprot;
  logic                            rvalid;
  logic                            rready;
  logic         [    AXI_ID_W-1:0] rid;
  logic         [  AXI_DATA_W-1:0] rdata;
  logic         [             1:0] rresp;
  logic                            rlast;
  logic         [ AXI_RUSER_W-1:0] ruser;
  logic                            awvalid;
  logic                            awready;
  logic         [    AXI_ID_W-1:0] awid;
  logic         [  AXI_ADDR_W-1:0] awaddr;
  logic         [             7:0] awlen;
  logic         [             2:0] awsize;
  logic         [             1:0] awburst;
  logic         [             3:0] awcache;
  logic         [             2:0] awprot;
  logic         [AXI_AWUSER_W-1:0] awuser;
  logic                            wvalid;
  logic                            wready;
  logic         [  AXI_DATA_W-1:0] wdata;
  logic         [  AXI_STRB_W-1:0] wstrb;
  logic                            wlast;
  logic         [ AXI_WUSER_W-1:0] wuser;
  logic                            bvalid;
  logic                            bready;
  logic         [    AXI_ID_W-1:0] bid;
  logic         [             1:0] bresp;

  // Standalone data buffer
  logic                            b2_mem_wr_valid;
  buf_wr_t                         b2_mem_wr;
  logic                            b2_mem_wr_ready;
  logic                            b2_ing_wr_valid;
  buf_wr_t                         b2_ing_wr;
  logic                            b2_ing_wr_ready;
  logic                            b2_egr_rd_valid;
  buf_rd_t                         b2_egr_rd;
  logic                            b2_egr_rd_ready;
  buf_rdata_t                      b2_egr_rdata;
  logic                            b2_mem_rd_valid;
  buf_rd_t                         b2_mem_rd;
  logic                            b2_mem_rd_ready;
  buf_rdata_t                      b2_mem_rdata;
  err_evt_t                        b2_ras_err;
  err_evt_t                        b2_mem_ras_err;

  initial clk = 1'b0;
  always #5ns clk = !clk;

  wf_mem_if u_mem_if (
      .clk                  (clk),
      .rst_n                (rst_n),
      .trk_mem_rd_valid     (trk_mem_rd_valid),
      .trk_mem_rd           (trk_mem_rd),
      .mem_trk_rd_ready     (mem_trk_rd_ready),
      .trk_mem_drop_valid   (trk_mem_drop_valid),
      .trk_mem_drop_id      (trk_mem_drop_id),
      .trk_mem_wr_valid     (trk_mem_wr_valid),
      .trk_mem_wr           (trk_mem_wr),
      .mem_trk_wr_ready     (mem_trk_wr_ready),
      .mem_trk_rdata_valid  (mem_trk_rdata_valid),
      .mem_trk_rdata        (mem_trk_rdata),
      .mem_trk_rd_done_valid(mem_trk_rd_done_valid),
      .mem_trk_rd_done_id   (mem_trk_rd_done_id),
      .mem_trk_wr_held_valid(mem_trk_wr_held_valid),
      .mem_trk_wr_held_id   (mem_trk_wr_held_id),
      .mem_trk_wr_free_valid(mem_trk_wr_free_valid),
      .mem_trk_wr_free_id   (mem_trk_wr_free_id),
      .mem_dir_meta_valid   (mem_dir_meta_valid),
      .mem_dir_meta         (mem_dir_meta),
      .dir_mem_rd_valid     (1'b0),
      .dir_mem_rd           ('0),
      .mem_dir_rd_ready     (),
      .dir_res_valid        (1'b0),
      .dir_res              ('0),
      .wb_mem_wr_valid      (1'b0),
      .wb_mem_wr            ('0),
      .wb_mem_wr_idx        ('0),
      .mem_wb_wr_ready      (),
      .mem_wb_done_valid    (),
      .mem_wb_done          (),
      .mem_wb_merged_valid  (),
      .mem_wb_merged_idx    (),
      .evc_mem_hold_valid   (evc_mem_hold_valid),
      .evc_mem_hold_line    (evc_mem_hold_line),
      .evc_mem_cancel_valid (evc_mem_cancel_valid),
      .evc_mem_cancel_line  (evc_mem_cancel_line),
      .mem_buf_wr_valid     (mem_buf_wr_valid),
      .mem_buf_wr           (mem_buf_wr),
      .buf_mem_wr_ready     (buf_mem_wr_ready),
      .mem_buf_rd_valid     (mem_buf_rd_valid),
      .mem_buf_rd           (mem_buf_rd),
      .buf_mem_rd_ready     (buf_mem_rd_ready),
      .buf_mem_rdata        (buf_mem_rdata),
      .home_axi_arvalid     (arvalid),
      .axi_home_arready     (arready),
      .home_axi_arid        (arid),
      .home_axi_araddr      (araddr),
      .home_axi_arlen       (arlen),
      .home_axi_arsize      (arsize),
      .home_axi_arburst     (arburst),
      .home_axi_arcache     (arcache),
      .home_axi_arprot      (arprot),
      .axi_home_rvalid      (rvalid),
      .home_axi_rready      (rready),
      .axi_home_rid         (rid),
      .axi_home_rdata       (rdata),
      .axi_home_rresp       (rresp),
      .axi_home_rlast       (rlast),
      .axi_home_ruser       (ruser),
      .home_axi_awvalid     (awvalid),
      .axi_home_awready     (awready),
      .home_axi_awid        (awid),
      .home_axi_awaddr      (awaddr),
      .home_axi_awlen       (awlen),
      .home_axi_awsize      (awsize),
      .home_axi_awburst     (awburst),
      .home_axi_awcache     (awcache),
      .home_axi_awprot      (awprot),
      .home_axi_awuser      (awuser),
      .home_axi_wvalid      (wvalid),
      .axi_home_wready      (wready),
      .home_axi_wdata       (wdata),
      .home_axi_wstrb       (wstrb),
      .home_axi_wlast       (wlast),
      .home_axi_wuser       (wuser),
      .axi_home_bvalid      (bvalid),
      .home_axi_bready      (bready),
      .axi_home_bid         (bid),
      .axi_home_bresp       (bresp),
      .inject_wq_be         (inject_wq_be),
      .inject_commit        (1'b0),
      .inject_pwt_meta      (inject_pwt_meta),
      .mem_wq_ras_err       (mem_wq_ras_err),
      .mem_commit_ras_err   (mem_commit_ras_err),
      .mem_pwt_ras_err      (mem_pwt_ras_err),
      .mem_ras_err          (mem_ras_err),
      .mem_wr_ras_err       (mem_wr_ras_err),
      .mem_perf             (mem_perf)
  );

  wf_data_buf u_buf (
      .clk             (clk),
      .rst_n           (rst_n),
      .mem_buf_wr_valid(mem_buf_wr_valid),
      .mem_buf_wr      (mem_buf_wr),
      .buf_mem_wr_ready(buf_mem_wr_ready),
      .ing_buf_wr_valid(ing_buf_wr_valid),
      .ing_buf_wr      (ing_buf_wr),
      .buf_ing_wr_ready(buf_ing_wr_ready),
      .egr_buf_rd_valid(egr_buf_rd_valid),
      .egr_buf_rd      (egr_buf_rd),
      .buf_egr_rd_ready(buf_egr_rd_ready),
      .buf_egr_rdata   (buf_egr_rdata),
      .mem_buf_rd_valid(mem_buf_rd_valid),
      .mem_buf_rd      (mem_buf_rd),
      .buf_mem_rd_ready(buf_mem_rd_ready),
      .buf_mem_rdata   (buf_mem_rdata),
      .buf_ras_err     (buf_ras_err)
  );

  tb_mem_axi_slave u_slave (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(arvalid),
      .arready(arready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .rvalid (rvalid),
      .rready (rready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .ruser  (ruser),
      .awvalid(awvalid),
      .awready(awready),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awuser (awuser),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wuser  (wuser),
      .bvalid (bvalid),
      .bready (bready),
      .bid    (bid),
      .bresp  (bresp)
  );

  wf_data_buf u_buf2 (
      .clk             (clk),
      .rst_n           (rst_n),
      .mem_buf_wr_valid(b2_mem_wr_valid),
      .mem_buf_wr      (b2_mem_wr),
      .buf_mem_wr_ready(b2_mem_wr_ready),
      .ing_buf_wr_valid(b2_ing_wr_valid),
      .ing_buf_wr      (b2_ing_wr),
      .buf_ing_wr_ready(b2_ing_wr_ready),
      .egr_buf_rd_valid(b2_egr_rd_valid),
      .egr_buf_rd      (b2_egr_rd),
      .buf_egr_rd_ready(b2_egr_rd_ready),
      .buf_egr_rdata   (b2_egr_rdata),
      .mem_buf_rd_valid(b2_mem_rd_valid),
      .mem_buf_rd      (b2_mem_rd),
      .buf_mem_rd_ready(b2_mem_rd_ready),
      .buf_mem_rdata   (b2_mem_rdata),
      .buf_ras_err     (b2_ras_err),
      .buf_mem_ras_err (b2_mem_ras_err)
  );

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL @%0d: %s", cyc, what);
    end
  endfunction

  always @(posedge clk) begin
    cyc <= cyc + 1;
  end

  `include "tb_mem_trk.svh"
  `include "tb_mem_buf2.svh"
  `include "tb_mem_cover.svh"
  `include "tb_mem_ras.svh"
  `include "tb_mem_tests.svh"

endmodule
