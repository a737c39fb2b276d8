// Wainfleet-HN home node slice.
// Requests enter through the ingress, are chained per line in the tracker and looked up
// once in the directory pipeline, whose D3 result drives snoops, memory and responses.
module wf_home
  import wf_pkg::*;
#(
    parameter variant_e VARIANT = VAR_SF
) (
    input logic      clk,
    input logic      rst_n,
    input slice_id_t slice_id,

    // Fabric inbound
    input  logic               fab_home_req_valid,
    input  req_msg_t           fab_home_req,
    output logic [NUM_CLS-1:0] home_fab_req_crd,
    input  logic               fab_home_rsp_valid,
    input  rsp_msg_t           fab_home_rsp,
    output logic               home_fab_rsp_crd,
    input  logic               fab_home_dat_valid,
    input  dat_msg_t           fab_home_dat,
    output logic               home_fab_dat_crd,

    // Fabric outbound
    output logic       home_fab_snp_valid,
    output snp_msg_t   home_fab_snp,
    input  logic       fab_home_snp_crd,
    output logic       home_fab_rsp_valid,
    output rsp_msg_t   home_fab_rsp,
    input  logic       fab_home_rsp_crd,
    output logic       home_fab_dat_valid,
    output dat_msg_t   home_fab_dat,
    input  logic       fab_home_dat_crd,
    output logic       home_fab_retry_valid,
    output retry_msg_t home_fab_retry,
    input  logic       fab_home_retry_ready,

    // AXI4 master
    output logic                    home_axi_arvalid,
    input  logic                    axi_home_arready,
    output logic [    AXI_ID_W-1:0] home_axi_arid,
    output logic [  AXI_ADDR_W-1:0] home_axi_araddr,
    output logic [             7:0] home_axi_arlen,
    output logic [             2:0] home_axi_arsize,
    output logic [             1:0] home_axi_arburst,
    output logic [             3:0] home_axi_arcache,
    output logic [             2:0] home_axi_arprot,
    input  logic                    axi_home_rvalid,
    output logic                    home_axi_rready,
    input  logic [    AXI_ID_W-1:0] axi_home_rid,
    input  logic [  AXI_DATA_W-1:0] axi_home_rdata,
    input  logic [             1:0] axi_home_rresp,
    input  logic                    axi_home_rlast,
    input  logic [ AXI_RUSER_W-1:0] axi_home_ruser,
    output logic                    home_axi_awvalid,
    input  logic                    axi_home_awready,
    output logic [    AXI_ID_W-1:0] home_axi_awid,
    output logic [  AXI_ADDR_W-1:0] home_axi_awaddr,
    output logic [             7:0] home_axi_awlen,
    output logic [             2:0] home_axi_awsize,
    output logic [             1:0] home_axi_awburst,
    output logic [             3:0] home_axi_awcache,
    output logic [             2:0] home_axi_awprot,
    output logic [AXI_AWUSER_W-1:0] home_axi_awuser,
    output logic                    home_axi_wvalid,
    input  logic                    axi_home_wready,
    output logic [  AXI_DATA_W-1:0] home_axi_wdata,
    output logic [  AXI_STRB_W-1:0] home_axi_wstrb,
    output logic                    home_axi_wlast,
    output logic [ AXI_WUSER_W-1:0] home_axi_wuser,
    input  logic                    axi_home_bvalid,
    output logic                    home_axi_bready,
    input  logic [    AXI_ID_W-1:0] axi_home_bid,
    input  logic [             1:0] axi_home_bresp,

    // APB registers
    input  logic                  apb_home_psel,
    input  logic                  apb_home_penable,
    input  logic                  apb_home_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_home_paddr,
    input  logic [APB_DATA_W-1:0] apb_home_pwdata,
    output logic [APB_DATA_W-1:0] home_apb_prdata,
    output logic                  home_apb_pready,
    output logic                  home_apb_pslverr,
    output logic                  home_irq
);

  // Error sources, in the order a log prefers them within one class
  localparam int unsigned NUM_ERR_SRC = 22;

  // Configuration rules. The data buffer splits a slot into its row and bank bits, the park
  // table and the staged picks take entries in groups of eight, and the register files hold at
  // most 128 rows. A tracker ID must also leave the top bit of an agent's txn clear.
  localparam int unsigned RESERVED = RSV_VICTIM + 2 * RSV_IO + RSV_EVICT;
  localparam int unsigned WQ_RF_ROWS = 64;
  localparam int unsigned WB_ROOM_MIN = 4;

  if ((TRK_ENTRIES & (TRK_ENTRIES - 1)) != 0 || TRK_ENTRIES < 8 || TRK_ENTRIES > 128)
  begin : g_bad_trk
    $error("TRK_ENTRIES (%0d) must be a power of two from 8 to 128", TRK_ENTRIES);
  end
  if (RESERVED >= TRK_ENTRIES) begin : g_bad_reserve
    $error("pool reservations (%0d) leave no shared entry of the %0d", RESERVED, TRK_ENTRIES);
  end
  if (RSV_VICTIM < 1 || RSV_IO < 1) begin : g_bad_own_reserve
    $error("RSV_VICTIM (%0d) and RSV_IO (%0d) must be at least 1", RSV_VICTIM, RSV_IO);
  end
  if (RSV_IO < IO_MAX_OUTSTANDING) begin : g_bad_io_window
    $error("RSV_IO (%0d) must hold the I/O write window of %0d", RSV_IO, IO_MAX_OUTSTANDING);
  end
  if (RSV_EVICT < EVC_HELD) begin : g_bad_evict_reserve
    $error("RSV_EVICT (%0d) must cover the %0d entries held for evictions", RSV_EVICT, EVC_HELD);
  end
  if (READ_SLOTS < 2 || READ_SLOTS > TRK_ENTRIES) begin : g_bad_read
    $error("READ_SLOTS (%0d) must be from 2 to TRK_ENTRIES (%0d)", READ_SLOTS, TRK_ENTRIES);
  end
  if (MEM_WQ_ENTRIES < 2 || MEM_WQ_ENTRIES > MEM_WR_PENDING || MEM_WQ_ENTRIES > WQ_RF_ROWS)
  begin : g_bad_write_queue
    $error("MEM_WQ_ENTRIES (%0d) must be from 2 to MEM_WR_PENDING (%0d) and at most %0d",
           MEM_WQ_ENTRIES, MEM_WR_PENDING, WQ_RF_ROWS);
  end
  if (WR_ID_SPACE > 128) begin : g_bad_pending
    $error("MEM_WR_PENDING and its placeholders or writebacks (%0d) exceed 128 entries",
           WR_ID_SPACE);
  end
  if (EVICT_SLOTS < 2 || EVICT_SLOTS > TRK_ENTRIES) begin : g_bad_evict
    $error("EVICT_SLOTS (%0d) must be from 2 to TRK_ENTRIES (%0d)", EVICT_SLOTS, TRK_ENTRIES);
  end
  if (MD_WB_ENTRIES <= WB_ROOM_MIN) begin : g_bad_writeback
    $error("MD_WB_ENTRIES (%0d) must exceed the %0d kept free for D0 to D3", MD_WB_ENTRIES,
           WB_ROOM_MIN);
  end

  logic rst_sync_n;

  // Ingress to tracker, snoop engine and data buffer
  logic                  ing_trk_req_valid;
  ing_req_t              ing_trk_req;
  logic [NUM_RPOOLS-1:0] trk_ing_room;
  logic [NUM_RPOOLS-1:0] trk_ing_admit;
  logic                  ing_trk_retry_valid;
  req_pool_e             ing_trk_retry_rpool;
  logic                  ing_trk_grant_valid;
  req_pool_e             ing_trk_grant_rpool;
  logic                  ing_trk_cancel_valid;
  req_pool_e             ing_trk_cancel_rpool;
  logic                  ing_trk_rsp_valid;
  rsp_msg_t              ing_trk_rsp;
  trk_id_t               ing_datchk_id;
  agent_id_t             ing_datchk_src;
  logic                  ing_datchk_beat;
  logic                  trk_ing_datchk_ok;
  logic      [BEATS-1:0] trk_ing_datchk_beats;
  line_addr_t            trk_ing_datchk_line;
  trk_id_t               ing_trk_rsp_err_id;
  line_addr_t            trk_ing_rsp_err_line;
  logic                  snp_ing_datchk_ok;
  logic                  ing_snp_rsp_valid;
  rsp_msg_t              ing_snp_rsp;
  logic                  ing_buf_wr_valid;
  buf_wr_t               ing_buf_wr;
  logic                  buf_ing_wr_ready;
  logic  [BUF_BANKS-1:0] buf_ing_bank_free;
  logic                  ing_dat_done_valid;
  dat_done_t             ing_dat_done;
  logic                  ing_egr_rsp_valid;
  rsp_msg_t              ing_egr_rsp;
  logic                  egr_ing_rsp_ready;

  // Tracker and directory pipeline
  logic                  trk_buf_alloc_valid;
  trk_id_t               trk_buf_alloc_id;
  logic                  trk_dir_req_valid;
  dir_lookup_t           trk_dir_req;
  logic                  dir_trk_req_ready;
  logic                  dir_trk_reissue_valid;
  trk_id_t               dir_trk_reissue_id;
  logic                  dir_res_valid;
  dir_result_t           dir_res;
  logic                  dir_res_prov;
  logic                  dir_confirm_valid;
  trk_id_t               dir_confirm_id;
  logic                  trk_dir_cmpl_valid;
  trk_id_t               trk_dir_cmpl_id;
  logic                  dir_ing_init_done;
  logic                  dir_trk_rd_valid;
  trk_id_t               dir_trk_rd_id;
  logic                  trk_dir_rd_taken;
  trk_vec_t              trk_dir_kill_hit;

  // Snoop engine
  logic                  snp_trk_done_valid;
  snp_done_t             snp_trk_done;
  logic                  snp_dir_stall;
  logic                  snp_egr_valid;
  snp_msg_t              snp_egr;
  logic                  egr_snp_ready;

  // Memory interface
  logic                  trk_mem_rd_valid;
  mem_rd_req_t           trk_mem_rd;
  logic                  mem_trk_rd_ready;
  logic                  trk_mem_drop_valid;
  trk_id_t               trk_mem_drop_id;
  logic                  trk_mem_wr_valid;
  mem_wr_req_t           trk_mem_wr;
  logic                  mem_trk_wr_ready;
  logic                  mem_trk_rdata_valid;
  mem_trk_evt_t          mem_trk_rdata;
  logic                  mem_trk_rd_done_valid;
  trk_id_t               mem_trk_rd_done_id;
  logic                  mem_trk_wr_held_valid;
  trk_id_t               mem_trk_wr_held_id;
  logic                  mem_trk_wr_free_valid;
  trk_id_t               mem_trk_wr_free_id;
  logic                  mem_dir_meta_valid;
  mem_meta_t             mem_dir_meta;
  logic                  mem_buf_wr_valid;
  buf_wr_t               mem_buf_wr;
  logic                  buf_mem_wr_ready;
  logic                  mem_buf_rd_valid;
  buf_rd_t               mem_buf_rd;
  logic                  buf_mem_rd_ready;
  buf_rdata_t            buf_mem_rdata;

  // Egress
  logic                  trk_egr_dat_valid;
  dat_rsp_req_t          trk_egr_dat;
  logic                  egr_trk_dat_ready;
  logic                  egr_trk_dat_sent_valid;
  trk_id_t               egr_trk_dat_sent_id;
  logic                  trk_egr_rsp_valid;
  rsp_msg_t              trk_egr_rsp;
  logic                  egr_trk_rsp_ready;
  logic                  egr_buf_rd_valid;
  buf_rd_t               egr_buf_rd;
  logic                  buf_egr_rd_ready;
  buf_rdata_t            buf_egr_rdata;

  // MD metadata reads and directory-cache writebacks
  logic                  dir_mem_rd_valid;
  mem_rd_req_t           dir_mem_rd;
  logic                  mem_dir_rd_ready;
  logic                  wb_mem_wr_valid;
  mem_wr_req_t           wb_mem_wr;
  md_wb_idx_t            wb_mem_wr_idx;
  logic                  mem_wb_wr_ready;
  logic                  mem_wb_done_valid;
  md_wb_done_t           mem_wb_done;
  logic                  mem_wb_merged_valid;
  md_wb_idx_t            mem_wb_merged_idx;
  logic                  mem_wb_lost_valid;
  line_addr_t            mem_wb_lost_line;
  logic                  wb_trk_kill_valid;
  line_addr_t            wb_trk_kill_line;

  // Evictions (SF)
  logic                  evc_trk_kill_valid;
  line_addr_t            evc_trk_kill_line;
  logic                  evc_mem_hold_valid;
  line_addr_t            evc_mem_hold_line;
  logic                  evc_mem_cancel_valid;
  line_addr_t            evc_mem_cancel_line;
  trk_id_t               trk_dir_evc_id;
  logic                  dir_trk_evc_valid;
  evict_req_t            dir_trk_evc;
  logic                  dir_evc_park_valid;
  line_addr_t            dir_evc_park_line;
  line_addr_t            dir_evc_look_line;
  logic                  evc_dir_look_hit;
  logic                  evc_dir_done_valid;
  sf_set_t               evc_dir_done_set;
  logic                  evc_snp_valid;
  evict_req_t            evc_snp;
  logic                  snp_evc_done_valid;
  snp_done_t             snp_evc_done;
  logic                  evc_trk_rel_valid;
  trk_id_t               evc_trk_rel_id;
  logic                  evc_mem_wr_valid;
  mem_wr_req_t           evc_mem_wr;
  logic                  mem_evc_wr_ready;
  perf_vec_t             evc_perf;

  logic [EVC_HELD_CNT_W-1:0] trk_dir_evc_held;
  logic [     EVC_CNT_W-1:0] evc_dir_free;

  // Atomics and I/O write ordering
  logic                  trk_io_arrive_valid;
  io_arrive_t            trk_io_arrive;
  line_addr_t            trk_io_arrive_line;
  logic                  io_trk_link_now;
  logic                  io_trk_ordered;
  logic                  io_trk_link_valid;
  trk_id_t               io_trk_link_id;
  logic                  trk_io_link_ready;
  logic                  io_trk_lookup_now;
  trk_vec_t              io_trk_lookup;
  trk_vec_t              io_trk_turn;
  logic                  trk_io_done_valid;
  trk_id_t               trk_io_done_id;
  line_be_t              io_mem_wr_be;
  mem_wr_req_t           trk_mem_wr_be;
  logic                  io_mem_wr_hold;
  logic                  trk_mem_wr_offer;
  logic                  mem_trk_wr_take;
  trk_id_t               snp_trk_rsp_err_id;
  line_addr_t            trk_snp_rsp_err_line;
  trk_id_t               snp_trk_dat_err_id;
  line_addr_t            trk_snp_dat_err_line;
  logic                  trk_atm_alloc_valid;
  atm_alloc_t            trk_atm_alloc;
  logic                  atm_trk_room;
  logic                  trk_atm_start_valid;
  trk_id_t               trk_atm_start_id;
  logic                  atm_trk_start_ready;
  logic                  atm_trk_done_valid;
  atm_done_t             atm_trk_done;
  buf_wr_t               atm_buf_ing_wr;
  logic                  atm_buf_rd_valid;
  buf_rd_t               atm_buf_rd;
  logic                  buf_atm_rd_ready;
  logic                  atm_buf_wr_valid;
  buf_wr_t               atm_buf_wr;
  logic                  buf_atm_wr_ready;
  buf_rdata_t            atm_egr_rdata;
  err_evt_t              atm_ras_err;
  err_evt_t              io_ras_err;
  err_evt_t              io_be_ras_err;
  logic                  io_buf_poison_valid;
  trk_id_t               io_buf_poison_slot;

  // Registers and RAS
  cfg_t                  cfg;
  logic                  regs_buf_inject;
  logic                  regs_mem_pwt_inject;
  logic [ TRK_CNT_W-1:0] trk_ras_active;
  err_evt_t              ing_ras_err;
  err_evt_t              ing_rsp_ras_err;
  err_evt_t              ing_dat_ras_err;
  err_evt_t              trk_ras_err;
  err_evt_t              dir_ras_err;
  err_evt_t              dir_park_ras_err;
  err_evt_t              dir_wb_ras_err;
  err_evt_t              dir_overflow_ras_err;
  err_evt_t              snp_ras_err;
  err_evt_t              snp_dat_ras_err;
  err_evt_t              mem_ras_err;
  err_evt_t              mem_wr_ras_err;
  err_evt_t              buf_ras_err;
  err_evt_t              buf_mem_ras_err;
  err_evt_t              mem_wq_ras_err;
  err_evt_t              mem_commit_ras_err;
  err_evt_t              mem_pwt_ras_err;
  err_evt_t              dir_meta_ras_err;
  err_evt_t              dir_wait_ras_err;
  perf_vec_t             ing_perf;
  perf_vec_t             trk_perf;
  perf_vec_t             dir_perf;
  perf_vec_t             snp_perf;
  perf_vec_t             mem_perf;
  logic                  cfg_ing_enable;

  // MD grants request credits only once software has zeroed memory and set the enable bit
  assign cfg_ing_enable = (VARIANT == VAR_SF) || cfg.md_enable;

  wf_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  wf_fab_ingress u_ingress (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .slice_id            (slice_id),
      .dir_ing_init_done   (dir_ing_init_done),
      .cfg_ing_enable      (cfg_ing_enable),
      .fab_home_req_valid  (fab_home_req_valid),
      .fab_home_req        (fab_home_req),
      .home_fab_req_crd    (home_fab_req_crd),
      .fab_home_rsp_valid  (fab_home_rsp_valid),
      .fab_home_rsp        (fab_home_rsp),
      .home_fab_rsp_crd    (home_fab_rsp_crd),
      .fab_home_dat_valid  (fab_home_dat_valid),
      .fab_home_dat        (fab_home_dat),
      .home_fab_dat_crd    (home_fab_dat_crd),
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
      .ing_trk_rsp_valid   (ing_trk_rsp_valid),
      .ing_trk_rsp         (ing_trk_rsp),
      .ing_datchk_id       (ing_datchk_id),
      .ing_datchk_src      (ing_datchk_src),
      .ing_datchk_beat     (ing_datchk_beat),
      .trk_ing_datchk_ok   (trk_ing_datchk_ok),
      .trk_ing_datchk_beats(trk_ing_datchk_beats),
      .trk_ing_datchk_line (trk_ing_datchk_line),
      .ing_trk_rsp_err_id  (ing_trk_rsp_err_id),
      .trk_ing_rsp_err_line(trk_ing_rsp_err_line),
      .snp_ing_datchk_ok   (snp_ing_datchk_ok),
      .ing_snp_rsp_valid   (ing_snp_rsp_valid),
      .ing_snp_rsp         (ing_snp_rsp),
      .ing_buf_wr_valid    (ing_buf_wr_valid),
      .ing_buf_wr          (ing_buf_wr),
      .buf_ing_wr_ready    (buf_ing_wr_ready),
      .buf_ing_bank_free   (buf_ing_bank_free),
      .ing_dat_done_valid  (ing_dat_done_valid),
      .ing_dat_done        (ing_dat_done),
      .ing_egr_rsp_valid   (ing_egr_rsp_valid),
      .ing_egr_rsp         (ing_egr_rsp),
      .egr_ing_rsp_ready   (egr_ing_rsp_ready),
      .ing_ras_err         (ing_ras_err),
      .ing_rsp_ras_err     (ing_rsp_ras_err),
      .ing_dat_ras_err     (ing_dat_ras_err),
      .ing_perf            (ing_perf)
  );

  wf_tracker #(
      .VARIANT(VARIANT)
  ) u_tracker (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .ing_trk_req_valid     (ing_trk_req_valid),
      .ing_trk_req           (ing_trk_req),
      .trk_ing_room          (trk_ing_room),
      .trk_ing_admit         (trk_ing_admit),
      .ing_trk_retry_valid   (ing_trk_retry_valid),
      .ing_trk_retry_rpool   (ing_trk_retry_rpool),
      .ing_trk_grant_valid   (ing_trk_grant_valid),
      .ing_trk_grant_rpool   (ing_trk_grant_rpool),
      .ing_trk_cancel_valid  (ing_trk_cancel_valid),
      .ing_trk_cancel_rpool  (ing_trk_cancel_rpool),
      .ing_trk_rsp_valid     (ing_trk_rsp_valid),
      .ing_trk_rsp           (ing_trk_rsp),
      .ing_datchk_id         (ing_datchk_id),
      .ing_datchk_src        (ing_datchk_src),
      .trk_ing_datchk_ok     (trk_ing_datchk_ok),
      .trk_ing_datchk_beats  (trk_ing_datchk_beats),
      .trk_ing_datchk_line   (trk_ing_datchk_line),
      .ing_trk_rsp_err_id    (ing_trk_rsp_err_id),
      .trk_ing_rsp_err_line  (trk_ing_rsp_err_line),
      .ing_dat_done_valid    (ing_dat_done_valid),
      .ing_dat_done          (ing_dat_done),
      .trk_dir_req_valid     (trk_dir_req_valid),
      .trk_dir_req           (trk_dir_req),
      .dir_trk_req_ready     (dir_trk_req_ready),
      .dir_trk_reissue_valid (dir_trk_reissue_valid),
      .dir_trk_reissue_id    (dir_trk_reissue_id),
      .dir_res_valid         (dir_res_valid),
      .dir_res               (dir_res),
      .dir_res_prov          (dir_res_prov),
      .dir_confirm_valid     (dir_confirm_valid),
      .dir_confirm_id        (dir_confirm_id),
      .trk_dir_cmpl_valid    (trk_dir_cmpl_valid),
      .trk_dir_cmpl_id       (trk_dir_cmpl_id),
      .dir_trk_rd_valid      (dir_trk_rd_valid),
      .dir_trk_rd_id         (dir_trk_rd_id),
      .trk_dir_rd_taken      (trk_dir_rd_taken),
      .trk_dir_kill_hit      (trk_dir_kill_hit),
      .snp_trk_done_valid    (snp_trk_done_valid),
      .snp_trk_done          (snp_trk_done),
      .trk_mem_rd_valid      (trk_mem_rd_valid),
      .trk_mem_rd            (trk_mem_rd),
      .mem_trk_rd_ready      (mem_trk_rd_ready),
      .trk_mem_drop_valid    (trk_mem_drop_valid),
      .trk_mem_drop_id       (trk_mem_drop_id),
      .trk_mem_wr_valid      (trk_mem_wr_valid),
      .trk_mem_wr            (trk_mem_wr),
      .mem_trk_wr_ready      (mem_trk_wr_take),
      .mem_trk_rdata_valid   (mem_trk_rdata_valid),
      .mem_trk_rdata         (mem_trk_rdata),
      .mem_trk_rd_done_valid (mem_trk_rd_done_valid),
      .mem_trk_rd_done_id    (mem_trk_rd_done_id),
      .mem_trk_wr_held_valid (mem_trk_wr_held_valid),
      .mem_trk_wr_held_id    (mem_trk_wr_held_id),
      .mem_trk_wr_free_valid (mem_trk_wr_free_valid),
      .mem_trk_wr_free_id    (mem_trk_wr_free_id),
      .evc_trk_kill_valid    (evc_trk_kill_valid),
      .evc_trk_kill_line     (evc_trk_kill_line),
      .trk_dir_evc_held      (trk_dir_evc_held),
      .trk_dir_evc_id        (trk_dir_evc_id),
      .dir_trk_evc_valid     (dir_trk_evc_valid),
      .dir_trk_evc           (dir_trk_evc),
      .evc_trk_rel_valid     (evc_trk_rel_valid),
      .evc_trk_rel_id        (evc_trk_rel_id),
      .trk_io_arrive_valid   (trk_io_arrive_valid),
      .trk_io_arrive         (trk_io_arrive),
      .trk_io_arrive_line    (trk_io_arrive_line),
      .io_trk_link_now       (io_trk_link_now),
      .io_trk_ordered        (io_trk_ordered),
      .io_trk_link_valid     (io_trk_link_valid),
      .io_trk_link_id        (io_trk_link_id),
      .trk_io_link_ready     (trk_io_link_ready),
      .io_trk_lookup_now     (io_trk_lookup_now),
      .io_trk_lookup         (io_trk_lookup),
      .io_trk_turn           (io_trk_turn),
      .trk_io_done_valid     (trk_io_done_valid),
      .trk_io_done_id        (trk_io_done_id),
      .trk_atm_alloc_valid   (trk_atm_alloc_valid),
      .trk_atm_alloc         (trk_atm_alloc),
      .atm_trk_room          (atm_trk_room),
      .trk_atm_start_valid   (trk_atm_start_valid),
      .trk_atm_start_id      (trk_atm_start_id),
      .atm_trk_start_ready   (atm_trk_start_ready),
      .atm_trk_done_valid    (atm_trk_done_valid),
      .atm_trk_done          (atm_trk_done),
      .trk_egr_dat_valid     (trk_egr_dat_valid),
      .trk_egr_dat           (trk_egr_dat),
      .egr_trk_dat_ready     (egr_trk_dat_ready),
      .egr_trk_dat_sent_valid(egr_trk_dat_sent_valid),
      .egr_trk_dat_sent_id   (egr_trk_dat_sent_id),
      .trk_egr_rsp_valid     (trk_egr_rsp_valid),
      .trk_egr_rsp           (trk_egr_rsp),
      .egr_trk_rsp_ready     (egr_trk_rsp_ready),
      .snp_trk_rsp_err_id    (snp_trk_rsp_err_id),
      .trk_snp_rsp_err_line  (trk_snp_rsp_err_line),
      .snp_trk_dat_err_id    (snp_trk_dat_err_id),
      .trk_snp_dat_err_line  (trk_snp_dat_err_line),
      .trk_buf_alloc_valid   (trk_buf_alloc_valid),
      .trk_buf_alloc_id      (trk_buf_alloc_id),
      .trk_ras_active        (trk_ras_active),
      .trk_ras_err           (trk_ras_err),
      .trk_perf              (trk_perf)
  );

  if (VARIANT == VAR_SF) begin : g_sf
  wf_dir_pipe #(
      .VARIANT(VARIANT)
  ) u_dir_pipe (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .trk_dir_req_valid (trk_dir_req_valid),
      .trk_dir_req       (trk_dir_req),
      .dir_trk_req_ready (dir_trk_req_ready),
      .trk_dir_cmpl_valid(trk_dir_cmpl_valid),
      .trk_dir_cmpl_id   (trk_dir_cmpl_id),
      .snp_dir_stall     (snp_dir_stall),
      .dir_trk_reissue_valid(dir_trk_reissue_valid),
      .dir_trk_reissue_id(dir_trk_reissue_id),
      .trk_dir_evc_held  (trk_dir_evc_held),
      .trk_dir_evc_id    (trk_dir_evc_id),
      .dir_trk_evc_valid (dir_trk_evc_valid),
      .dir_trk_evc       (dir_trk_evc),
      .dir_evc_park_valid(dir_evc_park_valid),
      .dir_evc_park_line (dir_evc_park_line),
      .dir_evc_look_line (dir_evc_look_line),
      .evc_dir_look_hit  (evc_dir_look_hit),
      .evc_dir_free      (evc_dir_free),
      .evc_dir_done_valid(evc_dir_done_valid),
      .evc_dir_done_set  (evc_dir_done_set),
      .dir_res_valid     (dir_res_valid),
      .dir_res           (dir_res),
      .dir_ing_init_done (dir_ing_init_done),
      .mem_dir_meta_valid(mem_dir_meta_valid),
      .mem_dir_meta      (mem_dir_meta),
      .cfg               (cfg),
      .dir_ras_err       (dir_ras_err),
      .dir_park_ras_err  (dir_park_ras_err),
      .dir_perf          (dir_perf)
  );

  wf_evict u_evict (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .dir_evc_valid        (dir_trk_evc_valid),
      .dir_evc              (dir_trk_evc),
      .dir_evc_park_valid   (dir_evc_park_valid),
      .dir_evc_park_line    (dir_evc_park_line),
      .dir_evc_look_line    (dir_evc_look_line),
      .evc_dir_look_hit     (evc_dir_look_hit),
      .evc_dir_free         (evc_dir_free),
      .evc_dir_done_valid   (evc_dir_done_valid),
      .evc_dir_done_set     (evc_dir_done_set),
      .evc_snp_valid        (evc_snp_valid),
      .evc_snp              (evc_snp),
      .snp_evc_done_valid   (snp_evc_done_valid),
      .snp_evc_done         (snp_evc_done),
      .evc_trk_kill_valid   (evc_trk_kill_valid),
      .evc_trk_kill_line    (evc_trk_kill_line),
      .evc_trk_rel_valid    (evc_trk_rel_valid),
      .evc_trk_rel_id       (evc_trk_rel_id),
      .evc_mem_hold_valid   (evc_mem_hold_valid),
      .evc_mem_hold_line    (evc_mem_hold_line),
      .evc_mem_cancel_valid (evc_mem_cancel_valid),
      .evc_mem_cancel_line  (evc_mem_cancel_line),
      .evc_mem_wr_valid     (evc_mem_wr_valid),
      .evc_mem_wr           (evc_mem_wr),
      .mem_evc_wr_ready     (mem_evc_wr_ready),
      .mem_evc_wr_free_valid(mem_trk_wr_free_valid),
      .mem_evc_wr_free_id   (mem_trk_wr_free_id),
      .evc_perf             (evc_perf)
  );

    assign dir_mem_rd_valid  = 1'b0;
    assign dir_mem_rd        = '0;
    assign dir_trk_rd_valid  = 1'b0;
    assign dir_trk_rd_id     = '0;
    assign dir_res_prov      = 1'b0;
    assign dir_confirm_valid = 1'b0;
    assign dir_confirm_id    = '0;
    assign wb_mem_wr_valid   = 1'b0;
    assign wb_mem_wr         = '0;
    assign wb_mem_wr_idx     = '0;
    assign wb_trk_kill_valid = 1'b0;
    assign wb_trk_kill_line  = '0;
    assign dir_wb_ras_err       = '0;
    assign dir_overflow_ras_err = '0;
    assign dir_meta_ras_err     = '0;
    assign dir_wait_ras_err     = '0;

    // MD writeback returns have no reader in SF
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_md;
    assign unused_md = ^{trk_dir_rd_taken, trk_dir_kill_hit, mem_dir_rd_ready, mem_wb_wr_ready, mem_wb_done_valid, mem_wb_done,
        mem_wb_merged_valid, mem_wb_merged_idx, mem_wb_lost_valid, mem_wb_lost_line,
        wb_trk_kill_valid, wb_trk_kill_line};
    /* verilator lint_on UNUSEDSIGNAL */
  end else begin : g_md
    wf_dir_pipe_md u_dir_pipe (
        .clk                  (clk),
        .rst_n                (rst_sync_n),
        .trk_dir_req_valid    (trk_dir_req_valid),
        .trk_dir_req          (trk_dir_req),
        .dir_trk_req_ready    (dir_trk_req_ready),
        .trk_dir_cmpl_valid   (trk_dir_cmpl_valid),
        .trk_dir_cmpl_id      (trk_dir_cmpl_id),
        .snp_dir_stall        (snp_dir_stall),
        .dir_trk_reissue_valid(dir_trk_reissue_valid),
        .dir_trk_reissue_id   (dir_trk_reissue_id),
        .dir_res_valid        (dir_res_valid),
        .dir_res              (dir_res),
        .dir_res_prov         (dir_res_prov),
        .dir_confirm_valid    (dir_confirm_valid),
        .dir_confirm_id       (dir_confirm_id),
        .dir_ing_init_done    (dir_ing_init_done),
        .mem_dir_meta_valid   (mem_dir_meta_valid),
        .mem_dir_meta         (mem_dir_meta),
        .trk_mem_rd_valid     (trk_mem_rd_valid),
        .trk_mem_rd           (trk_mem_rd),
        .mem_trk_rd_ready     (mem_trk_rd_ready),
        .mem_trk_rd_done_valid(mem_trk_rd_done_valid),
        .mem_trk_rd_done_id   (mem_trk_rd_done_id),
        .dir_mem_rd_valid     (dir_mem_rd_valid),
        .dir_mem_rd           (dir_mem_rd),
        .mem_dir_rd_ready     (mem_dir_rd_ready),
        .dir_trk_rd_valid     (dir_trk_rd_valid),
        .dir_trk_rd_id        (dir_trk_rd_id),
        .trk_dir_rd_taken     (trk_dir_rd_taken),
        .trk_dir_kill_hit     (trk_dir_kill_hit),
        .wb_mem_wr_valid      (wb_mem_wr_valid),
        .wb_mem_wr            (wb_mem_wr),
        .wb_mem_wr_idx        (wb_mem_wr_idx),
        .mem_wb_wr_ready      (mem_wb_wr_ready),
        .mem_wb_done_valid    (mem_wb_done_valid),
        .mem_wb_done          (mem_wb_done),
        .mem_wb_merged_valid  (mem_wb_merged_valid),
        .mem_wb_merged_idx    (mem_wb_merged_idx),
        .mem_wb_lost_valid    (mem_wb_lost_valid),
        .mem_wb_lost_line     (mem_wb_lost_line),
        .wb_trk_kill_valid    (wb_trk_kill_valid),
        .wb_trk_kill_line     (wb_trk_kill_line),
        .cfg                  (cfg),
        .dir_ras_err          (dir_ras_err),
        .dir_park_ras_err     (dir_park_ras_err),
        .dir_wb_ras_err       (dir_wb_ras_err),
        .dir_overflow_ras_err (dir_overflow_ras_err),
        .dir_meta_ras_err     (dir_meta_ras_err),
        .dir_wait_ras_err     (dir_wait_ras_err),
        .dir_perf             (dir_perf)
    );
  

    // No eviction engine in MD: victims go to the writeback queue, whose creation kills the
    // speculative data of the line's tracker entries
    assign evc_trk_kill_valid   = wb_trk_kill_valid;
    assign evc_trk_kill_line    = wb_trk_kill_line;
    assign evc_mem_hold_valid   = 1'b0;
    assign evc_mem_hold_line    = '0;
    assign evc_mem_cancel_valid = 1'b0;
    assign evc_mem_cancel_line  = '0;
    assign evc_mem_wr_valid     = 1'b0;
    assign evc_mem_wr           = '0;
    assign evc_trk_rel_valid    = 1'b0;
    assign evc_trk_rel_id       = '0;
    assign evc_snp_valid        = 1'b0;
    assign evc_snp              = '0;
    assign evc_perf             = '0;
    assign dir_trk_evc_valid    = 1'b0;
    assign dir_trk_evc          = '0;
    assign dir_evc_park_valid   = 1'b0;
    assign dir_evc_park_line    = '0;
    assign dir_evc_look_line    = '0;
    assign evc_dir_look_hit     = 1'b0;
    assign evc_dir_free         = '0;
    assign evc_dir_done_valid   = 1'b0;
    assign evc_dir_done_set     = '0;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_evc;
    assign unused_evc = ^{trk_dir_evc_held, trk_dir_evc_id, snp_evc_done_valid, snp_evc_done,
        mem_evc_wr_ready, dir_evc_park_valid, dir_evc_park_line, dir_evc_look_line,
        evc_dir_look_hit, evc_dir_free, evc_dir_done_valid, evc_dir_done_set};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  wf_snoop u_snoop (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .dir_res_valid     (dir_res_valid),
      .dir_res           (dir_res),
      .evc_snp_valid     (evc_snp_valid),
      .evc_snp           (evc_snp),
      .snp_egr_valid     (snp_egr_valid),
      .snp_egr           (snp_egr),
      .egr_snp_ready     (egr_snp_ready),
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
      .snp_dir_stall     (snp_dir_stall),
      .snp_trk_rsp_err_id  (snp_trk_rsp_err_id),
      .trk_snp_rsp_err_line(trk_snp_rsp_err_line),
      .snp_trk_dat_err_id  (snp_trk_dat_err_id),
      .trk_snp_dat_err_line(trk_snp_dat_err_line),
      .snp_ras_err       (snp_ras_err),
      .snp_dat_ras_err   (snp_dat_ras_err),
      .snp_perf          (snp_perf)
  );

  wf_mem_if #(
      .VARIANT(VARIANT)
  ) u_mem_if (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .trk_mem_rd_valid     (trk_mem_rd_valid),
      .trk_mem_rd           (trk_mem_rd),
      .mem_trk_rd_ready     (mem_trk_rd_ready),
      .trk_mem_drop_valid   (trk_mem_drop_valid),
      .trk_mem_drop_id      (trk_mem_drop_id),
      .trk_mem_wr_valid     (trk_mem_wr_offer),
      .trk_mem_wr           (trk_mem_wr_be),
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
      .dir_mem_rd_valid     (dir_mem_rd_valid),
      .dir_mem_rd           (dir_mem_rd),
      .mem_dir_rd_ready     (mem_dir_rd_ready),
      .dir_res_valid        (dir_res_valid),
      .dir_res              (dir_res),
      .wb_mem_wr_valid      (wb_mem_wr_valid),
      .wb_mem_wr            (wb_mem_wr),
      .wb_mem_wr_idx        (wb_mem_wr_idx),
      .mem_wb_wr_ready      (mem_wb_wr_ready),
      .mem_wb_done_valid    (mem_wb_done_valid),
      .mem_wb_done          (mem_wb_done),
      .mem_wb_merged_valid  (mem_wb_merged_valid),
      .mem_wb_merged_idx    (mem_wb_merged_idx),
      .mem_wb_lost_valid    (mem_wb_lost_valid),
      .mem_wb_lost_line     (mem_wb_lost_line),
      .evc_mem_hold_valid   (evc_mem_hold_valid),
      .evc_mem_hold_line    (evc_mem_hold_line),
      .evc_mem_cancel_valid (evc_mem_cancel_valid),
      .evc_mem_cancel_line  (evc_mem_cancel_line),
      .evc_mem_wr_valid     (evc_mem_wr_valid),
      .evc_mem_wr           (evc_mem_wr),
      .mem_evc_wr_ready     (mem_evc_wr_ready),
      .mem_buf_wr_valid     (mem_buf_wr_valid),
      .mem_buf_wr           (mem_buf_wr),
      .buf_mem_wr_ready     (buf_mem_wr_ready),
      .mem_buf_rd_valid     (mem_buf_rd_valid),
      .mem_buf_rd           (mem_buf_rd),
      .buf_mem_rd_ready     (buf_mem_rd_ready),
      .buf_mem_rdata        (buf_mem_rdata),
      .home_axi_arvalid     (home_axi_arvalid),
      .axi_home_arready     (axi_home_arready),
      .home_axi_arid        (home_axi_arid),
      .home_axi_araddr      (home_axi_araddr),
      .home_axi_arlen       (home_axi_arlen),
      .home_axi_arsize      (home_axi_arsize),
      .home_axi_arburst     (home_axi_arburst),
      .home_axi_arcache     (home_axi_arcache),
      .home_axi_arprot      (home_axi_arprot),
      .axi_home_rvalid      (axi_home_rvalid),
      .home_axi_rready      (home_axi_rready),
      .axi_home_rid         (axi_home_rid),
      .axi_home_rdata       (axi_home_rdata),
      .axi_home_rresp       (axi_home_rresp),
      .axi_home_rlast       (axi_home_rlast),
      .axi_home_ruser       (axi_home_ruser),
      .home_axi_awvalid     (home_axi_awvalid),
      .axi_home_awready     (axi_home_awready),
      .home_axi_awid        (home_axi_awid),
      .home_axi_awaddr      (home_axi_awaddr),
      .home_axi_awlen       (home_axi_awlen),
      .home_axi_awsize      (home_axi_awsize),
      .home_axi_awburst     (home_axi_awburst),
      .home_axi_awcache     (home_axi_awcache),
      .home_axi_awprot      (home_axi_awprot),
      .home_axi_awuser      (home_axi_awuser),
      .home_axi_wvalid      (home_axi_wvalid),
      .axi_home_wready      (axi_home_wready),
      .home_axi_wdata       (home_axi_wdata),
      .home_axi_wstrb       (home_axi_wstrb),
      .home_axi_wlast       (home_axi_wlast),
      .home_axi_wuser       (home_axi_wuser),
      .axi_home_bvalid      (axi_home_bvalid),
      .home_axi_bready      (home_axi_bready),
      .axi_home_bid         (axi_home_bid),
      .axi_home_bresp       (axi_home_bresp),
      .inject_wq_be         (cfg.inject_wq_be),
      .inject_commit        (cfg.inject_commit),
      .inject_pwt_meta      (regs_mem_pwt_inject),
      .mem_wq_ras_err       (mem_wq_ras_err),
      .mem_commit_ras_err   (mem_commit_ras_err),
      .mem_pwt_ras_err      (mem_pwt_ras_err),
      .mem_ras_err          (mem_ras_err),
      .mem_wr_ras_err       (mem_wr_ras_err),
      .mem_perf             (mem_perf)
  );

  // Atomics sit between the memory interface and its data buffer port, catch atomic operands
  // on the inbound port and put the old word back into COMP_DATA
  wf_atomic u_atomic (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .trk_atm_alloc_valid(trk_atm_alloc_valid),
      .trk_atm_alloc      (trk_atm_alloc),
      .atm_trk_room       (atm_trk_room),
      .trk_atm_start_valid(trk_atm_start_valid),
      .trk_atm_start_id   (trk_atm_start_id),
      .atm_trk_start_ready(atm_trk_start_ready),
      .atm_trk_done_valid (atm_trk_done_valid),
      .atm_trk_done       (atm_trk_done),
      .trk_atm_cmpl_valid (trk_dir_cmpl_valid),
      .trk_atm_cmpl_id    (trk_dir_cmpl_id),
      .ing_buf_wr_valid   (ing_buf_wr_valid),
      .ing_buf_wr         (ing_buf_wr),
      .ing_buf_wr_opcode  (ing_dat_done.opcode),
      .buf_ing_wr_ready   (buf_ing_wr_ready),
      .atm_buf_ing_wr     (atm_buf_ing_wr),
      .mem_buf_rd_valid   (mem_buf_rd_valid),
      .mem_buf_rd         (mem_buf_rd),
      .buf_mem_rd_ready   (buf_mem_rd_ready),
      .mem_buf_wr_valid   (mem_buf_wr_valid),
      .mem_buf_wr         (mem_buf_wr),
      .buf_mem_wr_ready   (buf_mem_wr_ready),
      .atm_buf_rd_valid   (atm_buf_rd_valid),
      .atm_buf_rd         (atm_buf_rd),
      .buf_atm_rd_ready   (buf_atm_rd_ready),
      .buf_atm_rdata      (buf_mem_rdata),
      .atm_buf_wr_valid   (atm_buf_wr_valid),
      .atm_buf_wr         (atm_buf_wr),
      .buf_atm_wr_ready   (buf_atm_wr_ready),
      .egr_buf_rd_valid   (egr_buf_rd_valid),
      .egr_buf_rd         (egr_buf_rd),
      .buf_egr_rd_ready   (buf_egr_rd_ready),
      .buf_egr_rdata      (buf_egr_rdata),
      .atm_egr_rdata      (atm_egr_rdata),
      .atm_ras_err        (atm_ras_err)
  );

  wf_io_order u_io_order (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .trk_io_arrive_valid(trk_io_arrive_valid),
      .trk_io_arrive      (trk_io_arrive),
      .trk_io_arrive_line (trk_io_arrive_line),
      .io_trk_link_now    (io_trk_link_now),
      .io_trk_ordered     (io_trk_ordered),
      .io_trk_link_valid  (io_trk_link_valid),
      .io_trk_link_id     (io_trk_link_id),
      .trk_io_link_ready  (trk_io_link_ready),
      .io_trk_lookup_now  (io_trk_lookup_now),
      .io_trk_lookup      (io_trk_lookup),
      .dir_io_commit_valid(dir_res_valid),
      .dir_io_commit_id   (dir_res.trk_id),
      .io_trk_turn        (io_trk_turn),
      .trk_io_done_valid  (trk_io_done_valid),
      .trk_io_done_id     (trk_io_done_id),
      .ing_buf_wr_valid   (ing_buf_wr_valid),
      .ing_buf_wr         (ing_buf_wr),
      .ing_buf_wr_opcode  (ing_dat_done.opcode),
      .buf_ing_wr_ready   (buf_ing_wr_ready),
      .trk_io_wr_valid    (trk_mem_wr_valid),
      .trk_io_wr_id       (trk_mem_wr.trk_id),
      .trk_io_wr_taken    (mem_trk_wr_take && trk_mem_wr_offer),
      .io_mem_wr_be       (io_mem_wr_be),
      .io_mem_wr_hold     (io_mem_wr_hold),
      .inject_be          (cfg.inject_io_be),
      .io_buf_poison_valid(io_buf_poison_valid),
      .io_buf_poison_slot (io_buf_poison_slot),
      .io_ras_err         (io_ras_err),
      .io_be_ras_err      (io_be_ras_err)
  );

  // A partial I/O write over memory is written with its own byte enables
  always_comb begin
    trk_mem_wr_be    = trk_mem_wr;
    trk_mem_wr_be.be = io_mem_wr_be;
  end

  assign trk_mem_wr_offer = trk_mem_wr_valid && !io_mem_wr_hold;
  assign mem_trk_wr_take  = mem_trk_wr_ready && !io_mem_wr_hold;

  wf_data_buf u_data_buf (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .trk_buf_alloc_valid(trk_buf_alloc_valid),
      .trk_buf_alloc_id(trk_buf_alloc_id),
      .regs_buf_inject(regs_buf_inject),
      .io_buf_poison_valid(io_buf_poison_valid),
      .io_buf_poison_slot(io_buf_poison_slot),
      .mem_buf_wr_valid(atm_buf_wr_valid),
      .mem_buf_wr      (atm_buf_wr),
      .buf_mem_wr_ready(buf_atm_wr_ready),
      .ing_buf_wr_valid(ing_buf_wr_valid),
      .ing_buf_wr      (atm_buf_ing_wr),
      .buf_ing_wr_ready(buf_ing_wr_ready),
      .buf_ing_bank_free(buf_ing_bank_free),
      .egr_buf_rd_valid(egr_buf_rd_valid),
      .egr_buf_rd      (egr_buf_rd),
      .buf_egr_rd_ready(buf_egr_rd_ready),
      .buf_egr_rdata   (buf_egr_rdata),
      .mem_buf_rd_valid(atm_buf_rd_valid),
      .mem_buf_rd      (atm_buf_rd),
      .buf_mem_rd_ready(buf_atm_rd_ready),
      .buf_mem_rdata   (buf_mem_rdata),
      .buf_ras_err     (buf_ras_err),
      .buf_mem_ras_err (buf_mem_ras_err)
  );

  wf_fab_egress u_egress (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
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
      .buf_egr_rdata         (atm_egr_rdata),
      .home_fab_dat_valid    (home_fab_dat_valid),
      .home_fab_dat          (home_fab_dat),
      .fab_home_dat_crd      (fab_home_dat_crd)
  );

  wf_regs #(
      .VARIANT    (VARIANT),
      .NUM_ERR_SRC(NUM_ERR_SRC)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .slice_id         (slice_id),
      .apb_home_psel    (apb_home_psel),
      .apb_home_penable (apb_home_penable),
      .apb_home_pwrite  (apb_home_pwrite),
      .apb_home_paddr   (apb_home_paddr),
      .apb_home_pwdata  (apb_home_pwdata),
      .home_apb_prdata  (home_apb_prdata),
      .home_apb_pready  (home_apb_pready),
      .home_apb_pslverr (home_apb_pslverr),
      .cfg              (cfg),
      .regs_buf_inject  (regs_buf_inject),
      .regs_mem_pwt_inject(regs_mem_pwt_inject),
      .dir_ing_init_done(dir_ing_init_done),
      .trk_ras_active   (trk_ras_active),
      .ras_err          ({
        mem_pwt_ras_err,
        dir_wait_ras_err,
        dir_meta_ras_err,
        mem_commit_ras_err,
        mem_wq_ras_err,
        io_be_ras_err,
        dir_park_ras_err,
        dir_overflow_ras_err,
        dir_wb_ras_err,
        buf_mem_ras_err,
        snp_dat_ras_err,
        io_ras_err,
        atm_ras_err,
        mem_wr_ras_err,
        ing_dat_ras_err,
        ing_rsp_ras_err,
        buf_ras_err,
        mem_ras_err,
        snp_ras_err,
        dir_ras_err,
        trk_ras_err,
        ing_ras_err
      }),
      .perf             (ing_perf | trk_perf | dir_perf | snp_perf | mem_perf | evc_perf),
      .home_irq         (home_irq)
  );

endmodule
