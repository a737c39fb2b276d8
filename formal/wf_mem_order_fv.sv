// Formal harness for wf_mem_if: a read never reaches AR before the B of every write and
// placeholder of its line that the interface held when the read was accepted
module wf_mem_order_fv
  import wf_pkg::*;
  import wf_mem_pkg::*;
#(
    parameter variant_e VARIANT = VAR_SF,
    parameter bit       NARROW  = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic        trk_mem_rd_valid,
    input trk_id_t     trk_mem_rd_id,
    input line_addr_t  trk_mem_rd_line,
    input logic        trk_mem_wr_valid,
    input trk_id_t     trk_mem_wr_id,
    input line_addr_t  trk_mem_wr_line,

    input logic       dir_mem_rd_valid_in,
    input line_addr_t dir_mem_rd_line,
    input logic       wb_mem_wr_valid_in,
    input line_addr_t wb_mem_wr_line,

    input logic       evc_mem_hold_valid_in,
    input line_addr_t evc_mem_hold_line,
    input logic       evc_mem_cancel_valid_in,
    input line_addr_t evc_mem_cancel_line,
    input logic       evc_mem_wr_valid_in,
    input trk_id_t    evc_mem_wr_id,
    input line_addr_t evc_mem_wr_line,

    input logic                axi_home_arready,
    input logic                axi_home_awready,
    input logic                axi_home_bvalid,
    input logic [AXI_ID_W-1:0] axi_home_bid,
    input logic [         1:0] axi_home_bresp
);

  localparam bit IS_MD = (VARIANT == VAR_MD);
  localparam int unsigned ENTRIES = IS_MD ? PWT_ENTRIES_MD : PWT_ENTRIES_SF;

  // Requests carry only what the ordering reads. Byte enables, metadata, drops, the data
  // buffer and the R and W channels feed the data path, which is cut loose in the .sby, so they
  // are tied off here.
  mem_rd_req_t trk_mem_rd;
  mem_rd_req_t dir_mem_rd;
  mem_wr_req_t trk_mem_wr;
  mem_wr_req_t wb_mem_wr;
  mem_wr_req_t evc_mem_wr;

  assign trk_mem_rd = '{trk_id: trk_mem_rd_id, line_addr: trk_mem_rd_line, spec: 1'b1, meta_only: 1'b0};
  assign dir_mem_rd = '{trk_id: '0, line_addr: dir_mem_rd_line, spec: 1'b0, meta_only: 1'b1};
  assign trk_mem_wr = '{trk_id: trk_mem_wr_id, line_addr: trk_mem_wr_line, be: '1, default: '0};
  assign wb_mem_wr = '{line_addr: wb_mem_wr_line, meta_valid: 1'b1, meta_only: 1'b1, default: '0};
  assign evc_mem_wr = '{trk_id: evc_mem_wr_id, line_addr: evc_mem_wr_line, be: '1, default: '0};

  // Each variant drives only its own ports, as wf_home does
  logic dir_mem_rd_valid;
  logic wb_mem_wr_valid;
  logic evc_mem_hold_valid;
  logic evc_mem_cancel_valid;
  logic evc_mem_wr_valid;

  assign dir_mem_rd_valid     = IS_MD && dir_mem_rd_valid_in;
  assign wb_mem_wr_valid      = IS_MD && wb_mem_wr_valid_in;
  assign evc_mem_hold_valid   = !IS_MD && evc_mem_hold_valid_in;
  assign evc_mem_cancel_valid = !IS_MD && evc_mem_cancel_valid_in;
  assign evc_mem_wr_valid     = !IS_MD && evc_mem_wr_valid_in;

  logic                    mem_trk_rd_ready;
  logic                    mem_trk_wr_ready;
  logic                    mem_dir_rd_ready;
  logic                    mem_wb_wr_ready;
  logic                    mem_evc_wr_ready;
  logic                    home_axi_arvalid;
  logic [    AXI_ID_W-1:0] home_axi_arid;
  logic [  AXI_ADDR_W-1:0] home_axi_araddr;
  logic [             7:0] home_axi_arlen;
  logic                    home_axi_rready;
  logic                    home_axi_awvalid;
  logic [    AXI_ID_W-1:0] home_axi_awid;
  logic [  AXI_ADDR_W-1:0] home_axi_awaddr;
  logic [             7:0] home_axi_awlen;
  logic                    home_axi_bready;

  /* verilator lint_off PINCONNECTEMPTY */
  wf_mem_if #(
      .VARIANT(VARIANT)
  ) u_mem (
      .clk                  (clk),
      .rst_n                (rst_n),
      .trk_mem_rd_valid     (trk_mem_rd_valid),
      .trk_mem_rd           (trk_mem_rd),
      .mem_trk_rd_ready     (mem_trk_rd_ready),
      .trk_mem_drop_valid   (1'b0),
      .trk_mem_drop_id      ('0),
      .trk_mem_wr_valid     (trk_mem_wr_valid),
      .trk_mem_wr           (trk_mem_wr),
      .mem_trk_wr_ready     (mem_trk_wr_ready),
      .mem_trk_rdata_valid  (),
      .mem_trk_rdata        (),
      .mem_trk_rd_done_valid(),
      .mem_trk_rd_done_id   (),
      .mem_trk_wr_held_valid(),
      .mem_trk_wr_held_id   (),
      .mem_trk_wr_free_valid(),
      .mem_trk_wr_free_id   (),
      .mem_dir_meta_valid   (),
      .mem_dir_meta         (),
      .dir_mem_rd_valid     (dir_mem_rd_valid),
      .dir_mem_rd           (dir_mem_rd),
      .mem_dir_rd_ready     (mem_dir_rd_ready),
      .dir_res_valid        (1'b0),
      .dir_res              ('0),
      .wb_mem_wr_valid      (wb_mem_wr_valid),
      .wb_mem_wr            (wb_mem_wr),
      .wb_mem_wr_idx        ('0),
      .mem_wb_wr_ready      (mem_wb_wr_ready),
      .mem_wb_done_valid    (),
      .mem_wb_done          (),
      .mem_wb_merged_valid  (),
      .mem_wb_merged_idx    (),
      .evc_mem_hold_valid   (evc_mem_hold_valid),
      .evc_mem_hold_line    (evc_mem_hold_line),
      .evc_mem_cancel_valid (evc_mem_cancel_valid),
      .evc_mem_cancel_line  (evc_mem_cancel_line),
      .evc_mem_wr_valid     (evc_mem_wr_valid),
      .evc_mem_wr           (evc_mem_wr),
      .mem_evc_wr_ready     (mem_evc_wr_ready),
      .mem_buf_wr_valid     (),
      .mem_buf_wr           (),
      .buf_mem_wr_ready     (1'b1),
      .mem_buf_rd_valid     (),
      .mem_buf_rd           (),
      .buf_mem_rd_ready     (1'b1),
      .buf_mem_rdata        ('0),
      .home_axi_arvalid     (home_axi_arvalid),
      .axi_home_arready     (axi_home_arready),
      .home_axi_arid        (home_axi_arid),
      .home_axi_araddr      (home_axi_araddr),
      .home_axi_arlen       (home_axi_arlen),
      .home_axi_arsize      (),
      .home_axi_arburst     (),
      .home_axi_arcache     (),
      .home_axi_arprot      (),
      .axi_home_rvalid      (1'b0),
      .home_axi_rready      (home_axi_rready),
      .axi_home_rid         ('0),
      .axi_home_rdata       ('0),
      .axi_home_rresp       ('0),
      .axi_home_rlast       (1'b0),
      .axi_home_ruser       ('0),
      .home_axi_awvalid     (home_axi_awvalid),
      .axi_home_awready     (axi_home_awready),
      .home_axi_awid        (home_axi_awid),
      .home_axi_awaddr      (home_axi_awaddr),
      .home_axi_awlen       (home_axi_awlen),
      .home_axi_awsize      (),
      .home_axi_awburst     (),
      .home_axi_awcache     (),
      .home_axi_awprot      (),
      .home_axi_awuser      (),
      .home_axi_wvalid      (),
      .axi_home_wready      (1'b1),
      .home_axi_wdata       (),
      .home_axi_wstrb       (),
      .home_axi_wlast       (),
      .home_axi_wuser       (),
      .axi_home_bvalid      (axi_home_bvalid),
      .home_axi_bready      (home_axi_bready),
      .axi_home_bid         (axi_home_bid),
      .axi_home_bresp       (axi_home_bresp),
      .inject_wq_be         (1'b0),
      .inject_commit        (1'b0),
      .inject_pwt_meta      (1'b0),
      .mem_wq_ras_err       (),
      .mem_commit_ras_err   (),
      .mem_pwt_ras_err      (),
      .mem_ras_err          (),
      .mem_wr_ras_err       (),
      .mem_perf             ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Start in reset, then run
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    m_reset : assume (init_q ? !rst_n : rst_n);
  end

  // The watched line and read slot, picked once by the solver
  line_addr_t watch_line;
  rd_slot_t   watch_slot;

  always_ff @(posedge clk) begin
    watch_line <= watch_line;
    watch_slot <= watch_slot;
  end

  // Port events
  logic       aw_fire;
  logic       b_fire;
  logic       b_err;
  logic       rd_take;
  line_addr_t rd_line;
  logic       trk_wr_take;
  logic       evc_wr_take;
  logic       wb_take;
  logic       wr_watch;
  logic       wr_data_watch;
  logic       hold_watch;
  logic       cancel_watch;

  assign aw_fire = home_axi_awvalid && axi_home_awready;
  assign b_fire = axi_home_bvalid && home_axi_bready;
  assign b_err = (axi_home_bresp == AXI_RESP_SLVERR) || (axi_home_bresp == AXI_RESP_DECERR);
  assign rd_take = (trk_mem_rd_valid && mem_trk_rd_ready) || (dir_mem_rd_valid && mem_dir_rd_ready);
  assign rd_line = dir_mem_rd_valid ? dir_mem_rd.line_addr : trk_mem_rd.line_addr;
  assign trk_wr_take = trk_mem_wr_valid && mem_trk_wr_ready;
  assign evc_wr_take = evc_mem_wr_valid && mem_evc_wr_ready;
  assign wb_take = wb_mem_wr_valid && mem_wb_wr_ready;
  assign wr_data_watch = (trk_wr_take && (trk_mem_wr.line_addr == watch_line)) ||
      (evc_wr_take && (evc_mem_wr.line_addr == watch_line));
  assign wr_watch = wr_data_watch || (wb_take && (wb_mem_wr.line_addr == watch_line));
  assign hold_watch = evc_mem_hold_valid && (evc_mem_hold_line == watch_line);
  assign cancel_watch = evc_mem_cancel_valid && (evc_mem_cancel_line == watch_line);

  // AXI writes by ID: on AXI awaiting B, sent as one beat (metadata only), owed a second try
  // after a failed first, and being that second try
  pwt_vec_t aw_out_q;
  pwt_vec_t aw_meta_q;
  pwt_vec_t retry_due_q;
  pwt_vec_t second_q;
  logic     b_final;

  // In MD a write that memory's line state depends on alone (a writeback, or a data write that
  // leaves its line in I) is tried twice. That class is read from the table's flags, because the
  // state comes from the commit register file, which the proof leaves free. The proof checks the
  // holding of reads through both tries, and the checker and unit test check the class.
  assign b_final = !(IS_MD && b_err && !second_q[axi_home_bid] &&
      (u_mem.u_pwt.wb_valid_q[axi_home_bid] || u_mem.u_pwt.leaves_i_q[axi_home_bid]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_out_q    <= '0;
      aw_meta_q   <= '0;
      retry_due_q <= '0;
      second_q    <= '0;
    end else begin
      if (aw_fire) begin
        aw_out_q[home_axi_awid]    <= 1'b1;
        aw_meta_q[home_axi_awid]   <= (home_axi_awlen == 8'd0);
        second_q[home_axi_awid]    <= retry_due_q[home_axi_awid];
        retry_due_q[home_axi_awid] <= 1'b0;
      end
      if (b_fire) begin
        aw_out_q[axi_home_bid]    <= 1'b0;
        retry_due_q[axi_home_bid] <= !b_final;
      end
    end
  end

  // The slave answers only writes it has taken, once each
  always_comb begin
    m_b_out : assume (!axi_home_bvalid || aw_out_q[axi_home_bid]);
  end

  // One eviction per line, and at most EVICT_SLOTS of them. A placeholder that a write takes
  // over in this cycle no longer counts, but one cancelled in this cycle still does, because its
  // eviction slot is given back only at the cancel.
  pwt_vec_t hold_stay;
  logic     hold_line_taken;

  always_comb begin
    hold_line_taken = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      hold_stay[e] = u_mem.u_pwt.is_hold[e] &&
          !(u_mem.u_pwt.consume_vec[e] || u_mem.u_pwt.wr_load_vec[e]);
      if (u_mem.u_pwt.is_hold[e] && (u_mem.u_pwt.line_q[e] == evc_mem_hold_line)) begin
        hold_line_taken = 1'b1;
      end
    end
    for (int e = ENTRIES; e < PWT_ENTRIES; e++) begin
      hold_stay[e] = 1'b0;
    end
  end

  always_comb begin
    m_hold_line : assume (!evc_mem_hold_valid || !hold_line_taken);
    m_hold_count : assume (!evc_mem_hold_valid || ($countones(hold_stay) < EVICT_SLOTS));
  end

  // B as the interface registers it
  logic     b_seen_q;
  pwt_idx_t b_seen_id_q;
  logic     b_seen_final_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_seen_q <= 1'b0;
    end else begin
      b_seen_q <= b_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (b_fire) begin
      b_seen_id_q    <= axi_home_bid;
      b_seen_final_q <= b_final;
    end
  end

  // Reference of the watched line: the table entries holding its writes and its placeholder.
  // A write is applied in the cycle after acceptance, and the entry that takes it is its AXI ID.
  // It takes over the line's placeholder if that was in place before the write was accepted.
  pwt_vec_t live_q;
  logic     hold_live_q;
  pwt_idx_t hold_idx_q;
  logic     staged_q;
  logic     take_q;
  pwt_vec_t carrier;
  pwt_vec_t hold_tag;
  logic     cancel_live;
  pwt_vec_t live_clear;
  pwt_vec_t live_set;
  pwt_vec_t live_next;

  assign carrier = staged_q ? (u_mem.u_pwt.wr_load_vec | u_mem.u_pwt.combine_vec) : '0;
  assign hold_tag = hold_watch ? u_mem.u_pwt.hold_vec : '0;
  assign cancel_live = cancel_watch && hold_live_q && !take_q;

  always_comb begin
    live_clear = '0;
    if (b_seen_q && b_seen_final_q) begin
      live_clear[b_seen_id_q] = 1'b1;
    end
    if (cancel_live || (take_q && !carrier[hold_idx_q])) begin
      live_clear[hold_idx_q] = 1'b1;
    end
    live_set  = carrier | hold_tag;
    live_next = (live_q & ~live_clear) | live_set;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q      <= '0;
      hold_live_q <= 1'b0;
      staged_q    <= 1'b0;
      take_q      <= 1'b0;
    end else begin
      live_q   <= live_next;
      staged_q <= wr_watch;
      take_q   <= wr_data_watch && hold_live_q && !cancel_live && !take_q;
      if (hold_watch) begin
        hold_live_q <= 1'b1;
      end else if (cancel_live || take_q) begin
        hold_live_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hold_watch) begin
      hold_idx_q <= pwt_onehot_idx(u_mem.u_pwt.hold_vec);
    end
  end

  // The watched read: from acceptance into the watched slot to its AR, with the entries it
  // must outlive. A write accepted with it is added once its entry is known.
  logic     read_q;
  pwt_vec_t block_q;
  logic     add_q;
  logic     read_new;
  logic     read_ar;

  assign read_new = rd_take && (u_mem.u_rd.alloc_slot == watch_slot) && (rd_line == watch_line);
  assign read_ar  = read_q && home_axi_arvalid && (home_axi_arid == AXI_ID_W'(watch_slot));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q  <= 1'b0;
      block_q <= '0;
      add_q   <= 1'b0;
    end else if (read_new) begin
      read_q  <= 1'b1;
      block_q <= live_next;
      add_q   <= wr_watch;
    end else begin
      if (read_ar && axi_home_arready) begin
        read_q <= 1'b0;
      end
      block_q <= (block_q & live_next) | (add_q ? carrier : '0) |
          ((take_q && block_q[hold_idx_q]) ? carrier : '0);
      add_q <= 1'b0;
    end
  end

  // The read leaves for AR only once nothing it must outlive remains, and with its own line
  always_comb begin
    a_read_order : assert (!read_ar || (block_q == '0));
    a_read_line : assert (!read_ar || (home_axi_araddr[AXI_ADDR_W-1:LINE_OFS_W] == watch_line));
  end

  // A placeholder and a new write always find free entries, and a write of the watched line
  // goes to exactly one entry (which has not been sent on AW, checked below)
  always_comb begin
    a_hold_room :
    assert (!evc_mem_hold_valid ||
        ((u_mem.u_pwt.hold_vec != '0) && ((u_mem.u_pwt.hold_vec & u_mem.u_pwt.wr_load_vec) == '0)));
    a_write_room : assert (!u_mem.u_pwt.wr_alloc || (u_mem.u_pwt.alloc_free != '0));
    a_one_carrier : assert (!staged_q || ($countones(carrier) == 1));
  end

  // The rest carries the induction. Table: entries by state, the write stage, the counts
  // against the sizes, and the AW path of every issued entry.
  pwt_vec_t used;
  pwt_vec_t taken;
  pwt_vec_t queued;
  pwt_vec_t issued;
  pwt_vec_t holds;
  pwt_vec_t watch_entry;
  pwt_vec_t stage_line;
  pwt_vec_t in_pipe;
  pwt_vec_t b_pend;
  logic     stage_valid;
  logic     check_valid;
  pwt_idx_t check_idx;

  if (IS_MD) begin : g_check
    assign check_valid = u_mem.u_pwt.g_meta.check_valid_q;
    assign check_idx   = u_mem.u_pwt.g_meta.check_idx_q;
  end else begin : g_no_check
    assign check_valid = 1'b0;
    assign check_idx   = '0;
  end

  assign stage_valid = u_mem.u_pwt.st_wr_q || u_mem.u_pwt.st_md_q;

  always_comb begin
    for (int e = 0; e < PWT_ENTRIES; e++) begin
      used[e]        = (e < ENTRIES);
      taken[e]       = used[e] && (u_mem.u_pwt.state_q[e] != PWT_FREE);
      queued[e]      = used[e] && (u_mem.u_pwt.state_q[e] == PWT_QUEUED);
      issued[e]      = used[e] && (u_mem.u_pwt.state_q[e] == PWT_ISSUED);
      holds[e]       = used[e] && (u_mem.u_pwt.state_q[e] == PWT_HOLD);
      watch_entry[e] = taken[e] && (u_mem.u_pwt.line_q[e] == watch_line);
      stage_line[e]  = taken[e] && (u_mem.u_pwt.line_q[e] == u_mem.u_pwt.st_line_q);
      in_pipe[e]     = (u_mem.u_pwt.awvalid_q && (u_mem.u_pwt.aw_idx_q == pwt_idx_t'(e))) ||
          (check_valid && (check_idx == pwt_idx_t'(e)));
      b_pend[e]      = b_seen_q && (b_seen_id_q == pwt_idx_t'(e));
    end
  end

  logic [PEND_CNT_W:0] data_entries;
  logic [  MD_CNT_W:0] md_entries;
  logic [         4:0] hold_entries;

  always_comb begin
    data_entries = '0;
    md_entries   = '0;
    hold_entries = '0;
    for (int e = 0; e < PWT_ENTRIES; e++) begin
      if (queued[e] || issued[e]) begin
        if (u_mem.u_pwt.md_entry_q[e]) begin
          md_entries = md_entries + 1'b1;
        end else begin
          data_entries = data_entries + 1'b1;
        end
      end
      hold_entries = hold_entries + 5'(holds[e]);
    end
  end

  always_comb begin
    a_carrier_unsent : assert ((carrier & (issued | aw_out_q)) == '0);
    a_unused_free : assert ((u_mem.u_pwt.is_free | used) == '1);
    a_stage_one : assert (!(u_mem.u_pwt.st_wr_q && u_mem.u_pwt.st_md_q));
    a_stage_idle : assert (stage_valid || (u_mem.u_pwt.st_match_q == '0));
    a_stage_match : assert (!stage_valid || ((u_mem.u_pwt.st_match_q & ~stage_line) == '0));
    a_stage_writes :
    assert (!stage_valid || ((u_mem.u_pwt.st_match_q & ~holds) == (stage_line & ~holds)));
    a_pend_count :
    assert (32'(u_mem.u_pwt.pend_cnt_q) == 32'(data_entries) + 32'(u_mem.u_pwt.st_wr_q));
    a_pend_max : assert (32'(u_mem.u_pwt.pend_cnt_q) <= MEM_WR_PENDING);
    a_hold_max : assert (32'(hold_entries) <= EVICT_SLOTS);
    if (IS_MD) begin
      a_md_count :
      assert (32'(u_mem.u_pwt.md_cnt_q) == 32'(md_entries) + 32'(u_mem.u_pwt.st_md_q));
      a_md_max : assert (32'(u_mem.u_pwt.md_cnt_q) <= MD_WB_ENTRIES);
      a_md_no_hold : assert (holds == '0);
    end else begin
      a_sf_no_md :
      assert ((u_mem.u_pwt.md_entry_q == '0) && (u_mem.u_pwt.meta_only_q == '0) && !u_mem.u_pwt.st_md_q);
    end
  end

  // AW path: picked, in the check stage or AW register, on AXI, or answered. A failed
  // metadata-only write waits to be picked again.
  always_comb begin
    a_pick_vec :
    assert (u_mem.u_pwt.pick_vec_q ==
        (u_mem.u_pwt.pick_valid_q ? (pwt_vec_t'(1) << u_mem.u_pwt.pick_idx_q) : '0));
    a_pick_state :
    assert ((u_mem.u_pwt.pick_vec_q & ~(queued | (issued & u_mem.u_pwt.reissue_q))) == '0);
    a_ready_state :
    assert ((u_mem.u_pwt.ready_q & ~(queued | (issued & u_mem.u_pwt.reissue_q))) == '0);
    a_ready_pick : assert ((u_mem.u_pwt.ready_q & u_mem.u_pwt.pick_vec_q) == '0);
    a_reissue_issued : assert ((u_mem.u_pwt.reissue_q & ~issued) == '0);
    a_retried_issued : assert ((u_mem.u_pwt.retried_q & queued) == '0);
    a_b_seen : assert (b_seen_q == u_mem.u_pwt.b_valid_q);
    a_b_seen_id : assert (!b_seen_q || (u_mem.u_pwt.b_id_q == AXI_ID_W'(b_seen_id_q)));
    a_b_seen_final : assert (!b_seen_q || (b_seen_final_q == !u_mem.u_pwt.b_retry));
    a_pipe_distinct :
    assert (!(check_valid && u_mem.u_pwt.awvalid_q) || (check_idx != u_mem.u_pwt.aw_idx_q));
    a_aw_line :
    assert (!u_mem.u_pwt.awvalid_q ||
        ((u_mem.u_pwt.aw_line_q == u_mem.u_pwt.line_q[u_mem.u_pwt.aw_idx_q]) &&
         (u_mem.u_pwt.aw_meta_only_q == u_mem.u_pwt.meta_only_q[u_mem.u_pwt.aw_idx_q])));
  end

  for (genvar e = 0; e < PWT_ENTRIES; e++) begin : g_entry
    logic [1:0] phases;

    assign phases = 2'(in_pipe[e]) + 2'(aw_out_q[e]) + 2'(b_pend[e]);

    always_comb begin
      a_phase_issued :
      assert ((issued[e] && !u_mem.u_pwt.reissue_q[e]) ? (phases == 2'd1) : (phases == 2'd0));
      a_retry_due :
      assert (retry_due_q[e] == (issued[e] && ((u_mem.u_pwt.retried_q[e] &&
          (u_mem.u_pwt.reissue_q[e] || in_pipe[e])) || (b_pend[e] && !b_seen_final_q))));
      a_out_meta :
      assert (!aw_out_q[e] || ((aw_meta_q[e] == u_mem.u_pwt.meta_only_q[e]) &&
          (second_q[e] == u_mem.u_pwt.retried_q[e])));
      a_meta_wb :
      assert (!(taken[e] && u_mem.u_pwt.meta_only_q[e]) || u_mem.u_pwt.wb_valid_q[e] ||
          u_mem.u_pwt.leaves_i_q[e]);
      a_retried_md : assert (IS_MD || (!u_mem.u_pwt.retried_q[e] && !retry_due_q[e]));
    end
  end

  // One placeholder per line
  for (genvar e = 0; e < ENTRIES; e++) begin : g_hold_pair
    for (genvar f = e + 1; f < ENTRIES; f++) begin : g_other
      always_comb begin
        a_hold_unique :
        assert (!(holds[e] && holds[f]) || (u_mem.u_pwt.line_q[e] != u_mem.u_pwt.line_q[f]));
      end
    end
  end

  // Watched line: the reference's entries are the table's, the placeholder is its one held
  // entry, and a staged write of the line matched the placeholder exactly when it takes it over
  always_comb begin
    a_live : assert (live_q == watch_entry);
    a_hold_ref :
    assert ((watch_entry & holds) == (hold_live_q ? (pwt_vec_t'(1) << hold_idx_q) : '0));
    a_staged : assert (staged_q == (stage_valid && (u_mem.u_pwt.st_line_q == watch_line)));
    a_take :
    assert (!staged_q || ((u_mem.u_pwt.st_match_q & holds) ==
        (take_q ? (pwt_vec_t'(1) << hold_idx_q) : '0)));
    a_take_data : assert (!take_q || (staged_q && u_mem.u_pwt.st_wr_q && hold_live_q));
    a_one_queued : assert ($countones(watch_entry & queued) <= 1);
  end

  // Watched read: its slot's state, the lookup that carries it, and the AR register
  logic     slot_busy;
  logic     slot_lookup;
  logic     in_recheck;
  logic     in_lookup;

  assign slot_busy = (u_mem.u_rd.state_q[watch_slot] != RS_FREE) &&
      (u_mem.u_rd.state_q[watch_slot] != RS_DATA) && (u_mem.u_rd.state_q[watch_slot] != 3'd7);
  assign slot_lookup = (u_mem.u_rd.state_q[watch_slot] == RS_LOOKUP);
  assign in_recheck = u_mem.u_rd.recheck_valid_q && (u_mem.u_rd.recheck_slot_q == watch_slot);
  assign in_lookup = u_mem.u_rd.lookup_valid_q && (u_mem.u_rd.lookup_slot_q == watch_slot);

  always_comb begin
    a_read_slot :
    assert (read_q == (slot_busy && (u_mem.u_rd.line_q[watch_slot] == watch_line)));
    a_block_live : assert ((block_q & ~live_q) == '0);
    a_add : assert (!add_q || (read_q && staged_q &&
        (u_mem.u_rd.state_q[watch_slot] == RS_RECHECK)));
    a_ar_addr :
    assert (!u_mem.u_rd.arvalid_q ||
        (u_mem.u_rd.ar_line_q == u_mem.u_rd.line_q[u_mem.u_rd.ar_slot_q]));
    a_queued_clear :
    assert (!(read_q && ((u_mem.u_rd.state_q[watch_slot] == RS_ARQ) ||
        (u_mem.u_rd.state_q[watch_slot] == RS_AR))) || (block_q == '0));
    a_lookup_line :
    assert (!(slot_lookup && in_recheck) ||
        (u_mem.u_rd.recheck_line_q == u_mem.u_rd.line_q[watch_slot]));
    a_lookup_found :
    assert (!(read_q && slot_lookup && in_lookup) ||
        ((block_q & ~u_mem.u_pwt.recheck_live_q) == '0));
  end

  // Every slot is in the AR register exactly while in RS_AR, and in exactly one lookup stage
  // while in RS_LOOKUP
  for (genvar s = 0; s < READ_SLOTS; s++) begin : g_slot
    localparam rd_slot_t SLOT = rd_slot_t'(s);

    logic at_ar;
    logic at_lookup;
    logic stage_recheck;
    logic stage_lookup;

    assign at_ar = (u_mem.u_rd.state_q[s] == RS_AR);
    assign at_lookup = (u_mem.u_rd.state_q[s] == RS_LOOKUP);
    assign stage_recheck = u_mem.u_rd.recheck_valid_q && (u_mem.u_rd.recheck_slot_q == SLOT);
    assign stage_lookup = u_mem.u_rd.lookup_valid_q && (u_mem.u_rd.lookup_slot_q == SLOT);

    always_comb begin
      a_ar_slot : assert (at_ar == (u_mem.u_rd.arvalid_q && (u_mem.u_rd.ar_slot_q == SLOT)));
      a_lookup_stage :
      assert (at_lookup ? (stage_recheck != stage_lookup) : !(stage_recheck || stage_lookup));
    end
  end

  // Reached: reads sent after being held behind a write or placeholder, after waiting on a
  // named entry, after their placeholder was taken over by a write (SF), and after being held
  // behind a metadata-only write that failed and is sent again (MD)
  logic held_q;
  logic waited_q;
  logic took_q;
  logic retried_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q    <= 1'b0;
      waited_q  <= 1'b0;
      took_q    <= 1'b0;
      retried_q <= 1'b0;
    end else if (read_new) begin
      held_q    <= (live_next != '0) || wr_watch;
      waited_q  <= 1'b0;
      took_q    <= 1'b0;
      retried_q <= 1'b0;
    end else if (read_q) begin
      if (u_mem.u_rd.state_q[watch_slot] == RS_WAIT) begin
        waited_q <= 1'b1;
      end
      if (take_q && block_q[hold_idx_q]) begin
        took_q <= 1'b1;
      end
      if ((block_q & (retry_due_q | (aw_out_q & second_q))) != '0) begin
        retried_q <= 1'b1;
      end
    end
  end

  always_comb begin
    c_held_sent : cover (read_ar && held_q);
    c_wait_sent : cover (read_ar && waited_q);
    if (IS_MD) begin
      c_retry_sent : cover (read_ar && retried_q);
    end else begin
      c_take_sent : cover (read_ar && took_q);
    end
  end

  // The cover tasks send every request to one line and watch slot 0, which shortens their
  // search and only narrows what the proof allows
  if (NARROW) begin : g_narrow
    always_comb begin
      m_narrow :
      assume ((watch_line == '0) && (watch_slot == '0) && (trk_mem_rd_line == '0) &&
          (dir_mem_rd_line == '0) && (trk_mem_wr_line == '0) && (wb_mem_wr_line == '0) &&
          (evc_mem_wr_line == '0) && (evc_mem_hold_line == '0) && (evc_mem_cancel_line == '0));
    end
  end

endmodule
