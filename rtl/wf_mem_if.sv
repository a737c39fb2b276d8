// Memory interface: AXI4 master for speculative reads, drops and combined writes. Reads take
// one of 64 slots, wait behind any pending write or placeholder of their line, and write their
// beats into the entry's buffer slot. Writes sit in the pending-write table until their B, with
// at most one per line on AXI, but hold a write-queue entry and their data slot only until
// their W beats have been read. A write that meets a queued write of its line is combined by
// copying its enabled bytes over the older write's slot with a buffer read and a masked write
// per beat, and OR-ing the byte masks. We chose this over per-write masks merged on the W path
// because each AXI write then has exactly one slot and one mask, and combining is rare.
module wf_mem_if
  import wf_pkg::*;
  import wf_mem_pkg::*;
#(
    parameter variant_e VARIANT = VAR_SF
) (
    input logic clk,
    input logic rst_n,

    input  logic         trk_mem_rd_valid,
    input  mem_rd_req_t  trk_mem_rd,
    output logic         mem_trk_rd_ready,
    input  logic         trk_mem_drop_valid,
    input  trk_id_t      trk_mem_drop_id,
    input  logic         trk_mem_wr_valid,
    input  mem_wr_req_t  trk_mem_wr,
    output logic         mem_trk_wr_ready,
    output logic         mem_trk_rdata_valid,
    output mem_trk_evt_t mem_trk_rdata,
    output logic         mem_trk_rd_done_valid,
    output trk_id_t      mem_trk_rd_done_id,
    output logic         mem_trk_wr_held_valid,
    output trk_id_t      mem_trk_wr_held_id,
    output logic         mem_trk_wr_free_valid,
    output trk_id_t      mem_trk_wr_free_id,
    output logic         mem_dir_meta_valid,
    output mem_meta_t    mem_dir_meta,

    // MD metadata-only reads of the directory pipeline and metadata writebacks
    input  logic        dir_mem_rd_valid,
    input  mem_rd_req_t dir_mem_rd,
    output logic        mem_dir_rd_ready,
    input  logic        dir_res_valid,
    input  dir_result_t dir_res,
    input  logic        wb_mem_wr_valid,
    input  mem_wr_req_t wb_mem_wr,
    input  md_wb_idx_t  wb_mem_wr_idx,
    output logic        mem_wb_wr_ready,
    output logic        mem_wb_done_valid,
    output md_wb_done_t mem_wb_done,
    output logic        mem_wb_merged_valid,
    output md_wb_idx_t  mem_wb_merged_idx,
    output logic        mem_wb_lost_valid,
    output line_addr_t  mem_wb_lost_line,

    input logic       evc_mem_hold_valid,
    input line_addr_t evc_mem_hold_line,
    input logic       evc_mem_cancel_valid,
    input line_addr_t evc_mem_cancel_line,

    input  logic        evc_mem_wr_valid,
    input  mem_wr_req_t evc_mem_wr,
    output logic        mem_evc_wr_ready,

    output logic       mem_buf_wr_valid,
    output buf_wr_t    mem_buf_wr,
    input  logic       buf_mem_wr_ready,
    output logic       mem_buf_rd_valid,
    output buf_rd_t    mem_buf_rd,
    input  logic       buf_mem_rd_ready,
    input  buf_rdata_t buf_mem_rdata,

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

    // Check bits of the write queue's byte enables, of the MD committed state and of the MD
    // pending-write metadata
    input  logic     inject_wq_be = 1'b0,
    input  logic     inject_commit = 1'b0,
    input  logic     inject_pwt_meta = 1'b0,
    output err_evt_t mem_wq_ras_err,
    output err_evt_t mem_commit_ras_err,
    output err_evt_t mem_pwt_ras_err,

    output err_evt_t  mem_ras_err,
    output err_evt_t  mem_wr_ras_err,
    output perf_vec_t mem_perf

);

  logic       run_q;

  // Pending-write table
  logic       wr_fire;

  // Write port shared with eviction write-backs
  logic        wr_accept;
  logic        evc_wr_first_q;
  logic        evc_wr_fire;
  mem_wr_req_t wr_req;
  logic       wr_room;
  logic       pwt_rd_hit;
  logic       pwt_rd_same_cycle;
  line_addr_t recheck_line;
  logic       pwt_recheck_hit;
  pwt_idx_t   pwt_recheck_wait_idx;
  pwt_release_t pwt_release [PWT_RELEASES];
  logic       merge_push;
  merge_op_t  merge_op;
  logic       merge_room;
  logic       merge_room_two;
  logic       stale_valid;
  line_addr_t stale_line;
  logic       merge_done_valid;
  wq_idx_t    merge_done_idx;
  logic       wseq_push;
  w_order_t   wseq_push_order;
  wq_idx_t    wseq_wq;
  trk_id_t    wseq_slot;
  line_be_t   wseq_be;
  logic       wseq_be_read;
  logic       wseq_be_bad;
  logic       wseq_done;
  logic       wq_err_valid;
  trk_id_t    wq_err_slot;
  err_evt_t   wq_err_q;
  logic       b_err_valid;
  line_addr_t b_err_line;

  // Reads
  logic       r_fire;
  rd_slot_t   r_slot;
  logic       r_err;
  logic       r_beat;
  rd_slot_t   head_slot;
  logic       head_live;
  trk_id_t    head_trk_id;
  logic       head_dropped;
  logic       head_err;
  line_addr_t head_line;
  logic       head_done;
  logic       head_spec;
  logic       head_meta_only;
  logic       head_stale;
  logic       rd_err_valid;
  line_addr_t rd_err_line;

  // Buffer clients
  logic       rdata_wr_valid;
  buf_wr_t    rdata_wr;
  logic       rdata_wr_ready;
  logic       merge_wr_valid;
  buf_wr_t    merge_wr;
  logic       merge_wr_ready;
  logic       wr_merge_first_q;
  logic       wr_sel_merge;
  logic       wseq_rd_valid;
  buf_rd_t    wseq_rd;
  logic       wseq_rd_ready;
  logic       merge_rd_valid;
  buf_rd_t    merge_rd;
  logic       merge_rd_ready;
  logic       rd_merge_first_q;
  logic       rd_sel_merge;
  logic       buf_rd_fire;

  logic       wr_held_valid_q;
  trk_id_t    wr_held_id_q;
  logic       wr_free_valid_q;
  trk_id_t    wr_free_id_q;
  perf_vec_t  perf_q;
  err_evt_t   err_q;
  err_evt_t   wr_err_q;

  // Nothing is accepted until the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Read port: the directory pipeline's metadata reads go ahead of the tracker's
  logic                     rd_valid;
  mem_rd_req_t              rd_req;
  logic                     rd_ready;
  logic                     md_fire;
  logic                     md_room;
  logic                     meta_valid;

  // MD data writes carry the state their transaction committed, kept SECDED-coded per tracker
  // entry in a register file. It is read as the write is accepted and reaches the table with the
  // staged write. A commit and an accepted write of one entry in the same cycle read the older
  // state, as a flop would.
  logic [META_W-1:0] st_wr_meta;
  logic              st_wr_meta_bad;

  if (VARIANT == VAR_MD) begin : g_commit_meta
    md_meta_t                     commit_meta;
    logic       [     META_W-1:0] commit_code;
    logic       [     META_W-1:0] commit_wr_code;
    logic                         commit_inject_take;
    logic       [           63:0] commit_rd_data;
    logic       [     META_W-1:0] commit_rd_code;
    logic       [META_DATA_W-1:0] commit_fixed;
    logic       [     META_W-1:0] commit_recoded;
    logic                         commit_single;
    logic                         commit_double;
    logic                         commit_check_q;
    line_addr_t                   commit_line_q;
    err_evt_t                     commit_err_q;

    assign commit_meta = '{state: dir_res.next_state, vec: dir_res.next_vec};

    wf_secded_enc #(
        .DATA_W(META_DATA_W)
    ) u_commit_enc (
        .data_in (commit_meta),
        .code_out(commit_code)
    );

    // Injection inverts data bits 0 and 1 of the next row written, an uncorrectable pair
    wf_inject_arm u_commit_inject (
        .clk     (clk),
        .rst_n   (rst_n),
        .inject  (inject_commit),
        .eligible(dir_res_valid),
        .take    (commit_inject_take)
    );

    assign commit_wr_code = commit_code ^ META_W'({2{commit_inject_take}});

    wf_rf_128x64 #(
        .ROWS(TRK_ENTRIES)
    ) u_commit_rf (
        .clk    (clk),
        .rd_en  (wr_fire),
        .rd_addr(wr_req.trk_id),
        .rd_data(commit_rd_data),
        .wr_en  (dir_res_valid),
        .wr_addr(dir_res.trk_id),
        .wr_data(64'(commit_wr_code)),
        .wr_mask(64'({META_W{1'b1}}))
    );

    // A single-bit error is corrected and coded again. A double-bit error goes to memory as
    // read, so the line's next metadata read finds it uncorrectable.
    assign commit_rd_code = commit_rd_data[META_W-1:0];

    wf_secded_dec #(
        .DATA_W(META_DATA_W)
    ) u_commit_dec (
        .code_in   (commit_rd_code),
        .data_out  (commit_fixed),
        .single_err(commit_single),
        .double_err(commit_double)
    );

    wf_secded_enc #(
        .DATA_W(META_DATA_W)
    ) u_commit_recode (
        .data_in (commit_fixed),
        .code_out(commit_recoded)
    );

    assign st_wr_meta = commit_double ? commit_rd_code : commit_recoded;
    assign st_wr_meta_bad = commit_double;

    // Error log, one per staged write
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        commit_check_q <= 1'b0;
        commit_err_q   <= '0;
      end else begin
        commit_check_q               <= wr_fire;
        commit_err_q.hit             <= '0;
        commit_err_q.hit[ERR_DIR_CE] <= commit_check_q && commit_single;
        commit_err_q.hit[ERR_META]   <= commit_check_q && commit_double;
        if (commit_check_q && (commit_single || commit_double)) begin
          commit_err_q.line_addr <= commit_line_q;
          commit_err_q.agent     <= HOME_ID;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (wr_fire) begin
        commit_line_q <= wr_req.line_addr;
      end
    end

    assign mem_commit_ras_err = commit_err_q;

    // Only the entry and its committed state are kept
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_res;
    assign unused_res = ^dir_res ^ (^commit_rd_data[63:META_W]);
    /* verilator lint_on UNUSEDSIGNAL */
  end else begin : g_no_meta
    // SF writes carry no metadata, and AWUSER is zero
    assign st_wr_meta = '0;
    assign st_wr_meta_bad = 1'b0;
    assign mem_commit_ras_err = '0;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_res;
    assign unused_res = dir_res_valid ^ (^dir_res) ^ inject_commit;
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // A metadata writeback is accepted in the cycle it arrives, so other writes give way to it.
  // Eviction write-backs share the write port with the tracker, and the loser of a conflict
  // goes first next time. The tracker's ready does not depend on its own valid.
  assign wr_accept = run_q && wr_room && merge_room_two && !wb_mem_wr_valid;
  assign mem_trk_wr_ready = wr_accept && !(evc_mem_wr_valid && evc_wr_first_q);
  assign mem_evc_wr_ready = wr_accept && (evc_wr_first_q || !trk_mem_wr_valid);
  assign evc_wr_fire = evc_mem_wr_valid && mem_evc_wr_ready;
  assign wr_fire = (trk_mem_wr_valid && mem_trk_wr_ready) || evc_wr_fire;
  assign wr_req = evc_wr_fire ? evc_mem_wr : trk_mem_wr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evc_wr_first_q <= 1'b0;
    end else if (evc_mem_wr_valid && trk_mem_wr_valid && wr_accept) begin
      evc_wr_first_q <= !evc_wr_fire;
    end
  end

  assign mem_wb_wr_ready = run_q && md_room;
  assign md_fire = wb_mem_wr_valid && mem_wb_wr_ready;

  assign rd_valid = dir_mem_rd_valid || trk_mem_rd_valid;
  assign rd_req = dir_mem_rd_valid ? dir_mem_rd : trk_mem_rd;
  assign mem_dir_rd_ready = rd_ready;
  assign mem_trk_rd_ready = rd_ready && !dir_mem_rd_valid;

  // Only MD takes state from RUSER
  assign mem_dir_meta_valid = (VARIANT == VAR_MD) && meta_valid;

  wf_mem_pwt #(
      .VARIANT(VARIANT)
  ) u_pwt (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (run_q),
      .wr_fire         (wr_fire),
      .wr_line         (wr_req.line_addr),
      .wr_slot         (wr_req.trk_id),
      .wr_be           (wr_req.be),
      .st_wr_meta      (st_wr_meta),
      .st_wr_meta_bad  (st_wr_meta_bad),
      .wr_room         (wr_room),
      .md_fire         (md_fire),
      .md_line         (wb_mem_wr.line_addr),
      .md_meta         (wb_mem_wr.meta),
      .md_idx          (wb_mem_wr_idx),
      .md_room         (md_room),
      .md_done_valid   (mem_wb_done_valid),
      .md_done         (mem_wb_done),
      .md_merged_valid (mem_wb_merged_valid),
      .md_merged_idx   (mem_wb_merged_idx),
      .stale_valid     (stale_valid),
      .stale_line      (stale_line),
      .hold_valid      (evc_mem_hold_valid),
      .hold_line       (evc_mem_hold_line),
      .cancel_valid    (evc_mem_cancel_valid),
      .cancel_line     (evc_mem_cancel_line),
      .rd_line         (rd_req.line_addr),
      .rd_hit          (pwt_rd_hit),
      .rd_same_cycle   (pwt_rd_same_cycle),
      .recheck_line    (recheck_line),
      .recheck_hit     (pwt_recheck_hit),
      .recheck_wait_idx(pwt_recheck_wait_idx),
      .release_q       (pwt_release),
      .merge_push      (merge_push),
      .merge_op        (merge_op),
      .merge_done_valid(merge_done_valid),
      .merge_done_idx  (merge_done_idx),
      .home_axi_awvalid(home_axi_awvalid),
      .axi_home_awready(axi_home_awready),
      .home_axi_awid   (home_axi_awid),
      .home_axi_awaddr (home_axi_awaddr),
      .home_axi_awlen  (home_axi_awlen),
      .home_axi_awsize (home_axi_awsize),
      .home_axi_awburst(home_axi_awburst),
      .home_axi_awcache(home_axi_awcache),
      .home_axi_awprot (home_axi_awprot),
      .home_axi_awuser (home_axi_awuser),
      .wseq_push       (wseq_push),
      .wseq_push_order (wseq_push_order),
      .wseq_wq         (wseq_wq),
      .wseq_slot       (wseq_slot),
      .wseq_be_read    (wseq_be_read),
      .wseq_be         (wseq_be),
      .wseq_be_bad     (wseq_be_bad),
      .wseq_done       (wseq_done),
      .inject_be       (inject_wq_be),
      .inject_meta     (inject_pwt_meta),
      .axi_home_bvalid (axi_home_bvalid),
      .home_axi_bready (home_axi_bready),
      .axi_home_bid    (axi_home_bid),
      .axi_home_bresp  (axi_home_bresp),
      .b_err_valid     (b_err_valid),
      .b_err_line      (b_err_line),
      .meta_err        (mem_pwt_ras_err),
      .lost_valid      (mem_wb_lost_valid),
      .lost_line       (mem_wb_lost_line)
  );

  wf_mem_rd u_rd (
      .clk                 (clk),
      .rst_n               (rst_n),
      .run                 (run_q),
      .trk_mem_rd_valid    (rd_valid),
      .trk_mem_rd          (rd_req),
      .mem_trk_rd_ready    (rd_ready),
      .trk_mem_drop_valid  (trk_mem_drop_valid),
      .trk_mem_drop_id     (trk_mem_drop_id),
      .stale_valid         (stale_valid),
      .stale_line          (stale_line),
      .pwt_rd_hit          (pwt_rd_hit),
      .pwt_rd_same_cycle   (pwt_rd_same_cycle),
      .recheck_line        (recheck_line),
      .pwt_recheck_hit     (pwt_recheck_hit),
      .pwt_recheck_wait_idx(pwt_recheck_wait_idx),
      .pwt_release         (pwt_release),
      .home_axi_arvalid    (home_axi_arvalid),
      .axi_home_arready    (axi_home_arready),
      .home_axi_arid       (home_axi_arid),
      .home_axi_araddr     (home_axi_araddr),
      .home_axi_arlen      (home_axi_arlen),
      .home_axi_arsize     (home_axi_arsize),
      .home_axi_arburst    (home_axi_arburst),
      .home_axi_arcache    (home_axi_arcache),
      .home_axi_arprot     (home_axi_arprot),
      .r_fire              (r_fire),
      .r_slot              (r_slot),
      .r_err               (r_err),
      .r_beat              (r_beat),
      .head_slot           (head_slot),
      .head_live           (head_live),
      .head_trk_id         (head_trk_id),
      .head_dropped        (head_dropped),
      .head_err            (head_err),
      .head_line           (head_line),
      .head_spec           (head_spec),
      .head_meta_only      (head_meta_only),
      .head_stale          (head_stale),
      .head_done           (head_done)
  );

  wf_mem_rdata u_rdata (
      .clk                  (clk),
      .rst_n                (rst_n),
      .axi_home_rvalid      (axi_home_rvalid),
      .home_axi_rready      (home_axi_rready),
      .axi_home_rid         (axi_home_rid),
      .axi_home_rdata       (axi_home_rdata),
      .axi_home_rresp       (axi_home_rresp),
      .axi_home_rlast       (axi_home_rlast),
      .axi_home_ruser       (axi_home_ruser),
      .r_fire               (r_fire),
      .r_slot               (r_slot),
      .r_err                (r_err),
      .r_beat               (r_beat),
      .head_slot            (head_slot),
      .head_live            (head_live),
      .head_trk_id          (head_trk_id),
      .head_dropped         (head_dropped),
      .head_err             (head_err),
      .head_line            (head_line),
      .head_spec            (head_spec),
      .head_meta_only       (head_meta_only),
      .head_stale           (head_stale),
      .head_done            (head_done),
      .rdata_wr_valid       (rdata_wr_valid),
      .rdata_wr             (rdata_wr),
      .rdata_wr_ready       (rdata_wr_ready),
      .mem_trk_rdata_valid  (mem_trk_rdata_valid),
      .mem_trk_rdata        (mem_trk_rdata),
      .mem_trk_rd_done_valid(mem_trk_rd_done_valid),
      .mem_trk_rd_done_id   (mem_trk_rd_done_id),
      .mem_dir_meta_valid   (meta_valid),
      .mem_dir_meta         (mem_dir_meta),
      .rd_err_valid         (rd_err_valid),
      .rd_err_line          (rd_err_line)
  );

  wf_mem_wseq u_wseq (
      .clk            (clk),
      .rst_n          (rst_n),
      .wseq_push      (wseq_push),
      .wseq_push_order(wseq_push_order),
      .wseq_wq        (wseq_wq),
      .wseq_slot      (wseq_slot),
      .wseq_be_read   (wseq_be_read),
      .wseq_be        (wseq_be),
      .wseq_be_bad    (wseq_be_bad),
      .wseq_done      (wseq_done),
      .be_err_valid   (wq_err_valid),
      .be_err_slot    (wq_err_slot),
      .rd_valid       (wseq_rd_valid),
      .rd             (wseq_rd),
      .rd_ready       (wseq_rd_ready),
      .rdata          (buf_mem_rdata),
      .home_axi_wvalid(home_axi_wvalid),
      .axi_home_wready(axi_home_wready),
      .home_axi_wdata (home_axi_wdata),
      .home_axi_wstrb (home_axi_wstrb),
      .home_axi_wlast (home_axi_wlast),
      .home_axi_wuser (home_axi_wuser)
  );

  wf_mem_merge u_merge (
      .clk             (clk),
      .rst_n           (rst_n),
      .merge_push      (merge_push),
      .merge_op        (merge_op),
      .merge_room      (merge_room),
      .merge_room_two  (merge_room_two),
      .rd_valid        (merge_rd_valid),
      .rd              (merge_rd),
      .rd_ready        (merge_rd_ready),
      .rdata           (buf_mem_rdata),
      .wr_valid        (merge_wr_valid),
      .wr              (merge_wr),
      .wr_ready        (merge_wr_ready),
      .merge_done_valid(merge_done_valid),
      .merge_done_idx  (merge_done_idx)
  );

  // Buffer write port: R data and merges, the loser of a conflict goes first next time
  assign wr_sel_merge = merge_wr_valid && (!rdata_wr_valid || wr_merge_first_q);
  assign mem_buf_wr_valid = rdata_wr_valid || merge_wr_valid;
  assign mem_buf_wr = wr_sel_merge ? merge_wr : rdata_wr;
  assign rdata_wr_ready = buf_mem_wr_ready && !wr_sel_merge;
  assign merge_wr_ready = buf_mem_wr_ready && wr_sel_merge;

  // Buffer read port: W data and merges, same rule
  assign rd_sel_merge = merge_rd_valid && (!wseq_rd_valid || rd_merge_first_q);
  assign mem_buf_rd_valid = wseq_rd_valid || merge_rd_valid;
  assign mem_buf_rd = rd_sel_merge ? merge_rd : wseq_rd;
  assign wseq_rd_ready = buf_mem_rd_ready && !rd_sel_merge;
  assign merge_rd_ready = buf_mem_rd_ready && rd_sel_merge;
  assign buf_rd_fire = mem_buf_rd_valid && buf_mem_rd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_merge_first_q <= 1'b0;
      rd_merge_first_q <= 1'b0;
    end else begin
      if (rdata_wr_valid && merge_wr_valid && buf_mem_wr_ready) begin
        wr_merge_first_q <= !wr_sel_merge;
      end
      if (wseq_rd_valid && merge_rd_valid && buf_mem_rd_ready) begin
        rd_merge_first_q <= !rd_sel_merge;
      end
    end
  end

  // Tracker events: a slot is free once its second beat has been read for W or merged away
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_held_valid_q <= 1'b0;
      wr_free_valid_q <= 1'b0;
    end else begin
      wr_held_valid_q <= wr_fire;
      wr_free_valid_q <= buf_rd_fire && mem_buf_rd.beat;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_fire) begin
      wr_held_id_q <= wr_req.trk_id;
    end
    if (buf_rd_fire) begin
      wr_free_id_q <= mem_buf_rd.slot;
    end
  end

  assign mem_trk_wr_held_valid = wr_held_valid_q;
  assign mem_trk_wr_held_id = wr_held_id_q;
  assign mem_trk_wr_free_valid = wr_free_valid_q;
  assign mem_trk_wr_free_id = wr_free_id_q;

  // Counters and error logs, reads and write responses as separate sources so that both of one
  // cycle keep their line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_q   <= '0;
      err_q    <= '0;
      wr_err_q <= '0;
    end else begin
      perf_q                   <= '0;
      perf_q[PERF_MEM_READ]    <= home_axi_arvalid && axi_home_arready;
      perf_q[PERF_MEM_WRITE]   <= home_axi_awvalid && axi_home_awready;
      perf_q[PERF_SPEC_DROP]   <= trk_mem_drop_valid;
      err_q.hit                <= '0;
      err_q.hit[ERR_AXI_RD]    <= rd_err_valid;
      wr_err_q.hit             <= '0;
      wr_err_q.hit[ERR_AXI_WR] <= b_err_valid;
      if (rd_err_valid) begin
        err_q.line_addr <= rd_err_line;
        err_q.agent     <= HOME_ID;
      end
      if (b_err_valid) begin
        wr_err_q.line_addr <= b_err_line;
        wr_err_q.agent     <= HOME_ID;
      end
    end
  end

  assign mem_perf = perf_q;
  assign mem_ras_err = err_q;
  assign mem_wr_ras_err = wr_err_q;

  // A write whose byte-enable copies differ, logged at its first beat with the slot and beat in
  // place of the line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_err_q <= '0;
    end else begin
      wq_err_q.hit <= '0;
      if (wq_err_valid) begin
        wq_err_q.hit[ERR_BUF_PAR] <= 1'b1;
        wq_err_q.line_addr        <= LINE_ADDR_W'({wq_err_slot, 1'b0});
        wq_err_q.agent            <= HOME_ID;
      end
    end
  end

  assign mem_wq_ras_err = wq_err_q;

  // A tracker write always carries data, and a writeback's slot and strobes are not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_md;
  assign unused_md = wr_req.meta_only ^ wr_req.meta_valid ^ (^wr_req.meta) ^ wb_mem_wr.meta_only
      ^ wb_mem_wr.meta_valid ^ (^wb_mem_wr.trk_id) ^ (^wb_mem_wr.be);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
