// Pending-write table: every line with a write queued for AW, a write on AXI awaiting B, or a
// placeholder. A write with data also holds one of the 16 write-queue entries (slot, byte
// enables, merges) until its W beats have been read, after which only the line waits for B.
// A new write is compared with the table in its acceptance cycle and applied in the next: it
// combines into the line's queued write, takes over its placeholder, or waits behind its issued
// write. Entries that are free to go to AW are marked one cycle ahead, and one of them is picked
// into a register in front of the AW register. An MD metadata writeback is a write without a
// slot: it is sent as one beat and hands its metadata to a queued write of its line. An MD write
// that is memory's only record of its line's state (one carrying a writeback, or a data write that
// leaves the line in I) is sent once more after an error response, as a metadata-only beat, since
// its data has left the slot. The byte enables of the write queue are kept twice, and a write
// whose two copies differ at its W read is sent poisoned. In MD the AWUSER word of each entry is
// SECDED-checked in a stage between the pick and the AW register.
module wf_mem_pwt
  import wf_pkg::*;
  import wf_mem_pkg::*;
#(
    parameter variant_e VARIANT = VAR_SF
) (
    input logic clk,
    input logic rst_n,
    input logic run,

    // Accepted write and its room. A write enters the table in the cycle after acceptance, when
    // MD also gives its committed metadata and whether that word was found uncorrectable.
    input  logic                    wr_fire,
    input  line_addr_t              wr_line,
    input  trk_id_t                 wr_slot,
    input  line_be_t                wr_be,
    input  logic       [META_W-1:0] st_wr_meta,
    input  logic                    st_wr_meta_bad,
    output logic                    wr_room,

    // MD metadata writebacks, never in the same cycle as a tracker write
    input  logic                     md_fire,
    input  line_addr_t               md_line,
    input  logic        [META_W-1:0] md_meta,
    input  md_wb_idx_t               md_idx,
    output logic                     md_room,
    output logic                     md_done_valid,
    output md_wb_done_t              md_done,
    output logic                     md_merged_valid,
    output md_wb_idx_t               md_merged_idx,

    // Metadata write entering the table, for reads already past their lookup
    output logic       stale_valid,
    output line_addr_t stale_line,

    // Placeholders
    input logic       hold_valid,
    input line_addr_t hold_line,
    input logic       cancel_valid,
    input line_addr_t cancel_line,

    // Lookup of a new read, with writes and holds of this cycle and staged writes counted as older
    input  line_addr_t rd_line,
    output logic       rd_hit,
    output logic       rd_same_cycle,

    // Registered lookup: the answer for the line presented in the cycle before
    input  line_addr_t recheck_line,
    output logic       recheck_hit,
    output pwt_idx_t   recheck_wait_idx,

    // Entries freed in the cycle before
    output pwt_release_t release_q[PWT_RELEASES],

    // Byte merges of combined writes
    output logic      merge_push,
    output merge_op_t merge_op,
    input  logic      merge_done_valid,
    input  wq_idx_t   merge_done_idx,

    // AW channel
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

    // W sequencing in AW order; a write-queue entry frees once its beats are read. The byte
    // enables come from a register file, in the cycle after each beat's read.
    output logic     wseq_push,
    output w_order_t wseq_push_order,
    input  wq_idx_t  wseq_wq,
    output trk_id_t  wseq_slot,
    input  logic     wseq_be_read,
    output line_be_t wseq_be,
    output logic     wseq_be_bad,
    input  logic     wseq_done,

    // Error injection into the copy of the byte enables and into the MD metadata rows
    input logic inject_be,
    input logic inject_meta,

    // B channel
    input  logic                axi_home_bvalid,
    output logic                home_axi_bready,
    input  logic [AXI_ID_W-1:0] axi_home_bid,
    input  logic [         1:0] axi_home_bresp,

    output logic       b_err_valid,
    output line_addr_t b_err_line,
    output err_evt_t   meta_err,

    // MD data write without a writeback that failed again on its retry
    output logic       lost_valid,
    output line_addr_t lost_line
);


  localparam int unsigned ENTRIES = (VARIANT == VAR_MD) ? PWT_ENTRIES_MD : PWT_ENTRIES_SF;
  localparam bit HAS_MD = (VARIANT == VAR_MD);
  localparam bit HAS_HOLD = (VARIANT == VAR_SF);

  function automatic pwt_vec_t used_mask();
    pwt_vec_t mask;
    mask = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      mask[e] = 1'b1;
    end
    return mask;
  endfunction

  localparam pwt_vec_t USED = used_mask();

  // Table entries
  pwt_state_e                   state_q           [   PWT_ENTRIES];
  line_addr_t                   line_q            [   PWT_ENTRIES];
  pwt_vec_t                     pred_pending_q;
  pwt_idx_t                     pred_idx_q        [   PWT_ENTRIES];
  pwt_vec_t                     has_wq_q;
  wq_idx_t                      wq_q              [   PWT_ENTRIES];
  logic        [PEND_CNT_W-1:0] pend_cnt_q;
  logic        [  MD_CNT_W-1:0] md_cnt_q;
  logic        [  WQ_CNT_W-1:0] wq_cnt_q;
  logic                         pend_dec;
  logic                         pend_b;
  logic                         md_dec;
  logic                         md_b;
  logic                         wq_dec;
  pwt_vec_t                     meta_only_q;
  pwt_vec_t                     md_entry_q;
  pwt_vec_t                     wb_valid_q;
  pwt_vec_t                     retried_q;
  pwt_vec_t                     leaves_i_q;
  pwt_vec_t                     reissue_q;
  md_wb_idx_t                   wb_idx_q          [   PWT_ENTRIES];
  logic                         aw_meta_only_q;

  // Write-queue entries
  wq_vec_t                      wq_busy_q;
  trk_id_t                      wq_slot_q         [MEM_WQ_ENTRIES];
  merge_cnt_t                   wq_merge_cnt_q    [MEM_WQ_ENTRIES];
  wq_vec_t                      wq_merging;
  logic                         wq_take;
  wq_idx_t                      wq_new;

  pwt_vec_t                     is_free;
  pwt_vec_t                     is_hold;
  pwt_vec_t                     is_queued;
  pwt_vec_t                     is_issued;
  pwt_vec_t                     alloc_free;
  pwt_vec_t                     merging;
  pwt_vec_t                     wr_match;
  pwt_vec_t                     rd_match;
  pwt_vec_t                     recheck_match;
  pwt_vec_t                     cancel_match;

  // AW issue
  pwt_vec_t                     aw_ready;
  pwt_vec_t                     ready_q;
  pwt_vec_t                     aw_eligible;
  pwt_vec_t                     aw_grant;
  logic                         aw_grant_valid;
  logic                         pick_valid_q;
  pwt_vec_t                     pick_vec_q;
  pwt_idx_t                     pick_idx_q;
  logic                         pick_blocked;
  logic                         pick_open;
  logic                         pick_load;
  logic                         aw_load;
  pwt_vec_t                     aw_load_vec;
  pwt_idx_t                     aw_load_idx;
  logic                         aw_room;
  logic                         aw_fill;
  pwt_idx_t                     aw_fill_idx;
  logic                         awvalid_q;
  pwt_idx_t                     aw_idx_q;
  line_addr_t                   aw_line_q;

  logic                         b_fire;
  logic                         b_valid_q;
  logic        [  AXI_ID_W-1:0] b_id_q;
  logic        [           1:0] b_resp_q;
  pwt_idx_t                     b_idx;
  logic                         b_hit;
  logic                         b_err;
  logic                         b_retry;
  logic                         b_free;
  pwt_vec_t                     free_b;
  pwt_vec_t                     retry_b;
  pwt_vec_t                     free_vec;
  logic                         md_done_valid_q;
  md_wb_done_t                  md_done_q;
  logic                         md_merged_valid_q;
  md_wb_idx_t                   md_merged_idx_q;
  logic                         lost_valid_q;
  line_addr_t                   lost_line_q;

  // Write stage between acceptance and the table
  logic                         md_in;
  logic                         acc_fire;
  line_addr_t                   acc_line;
  pwt_vec_t                     acc_match;
  logic                         st_wr_q;
  logic                         st_md_q;
  line_addr_t                   st_line_q;
  trk_id_t                      st_slot_q;
  line_be_t                     st_be_q;
  logic        [    META_W-1:0] st_md_meta_q;
  md_wb_idx_t                   st_md_idx_q;
  pwt_vec_t                     st_match_q;
  pwt_vec_t                     st_block;

  logic                         in_fire;
  line_addr_t                   in_line;
  logic        [    META_W-1:0] in_meta;
  logic                         in_meta_bad;
  dir_state_e                   in_state;
  logic                         in_leaves_i;

  logic                         hold_in;
  logic                         cancel_in;
  pwt_vec_t                     wr_queued_vec;
  pwt_vec_t                     wr_hold_vec;
  pwt_vec_t                     wr_pred_vec;
  logic                         wr_combine;
  logic                         wr_convert;
  logic                         wr_alloc;
  pwt_idx_t                     wr_queued_idx;
  wq_idx_t                      wr_queued_wq;
  pwt_idx_t                     wr_hold_idx;
  pwt_idx_t                     wr_new_idx;
  pwt_vec_t                     wr_load_vec;
  pwt_vec_t                     combine_vec;
  pwt_vec_t                     consume_vec;
  pwt_idx_t                     hold_idx;
  pwt_vec_t                     hold_vec;
  pwt_vec_t                     cancel_vec;
  pwt_vec_t                     rd_live;
  pwt_vec_t                     recheck_live_q;

  logic                         load_valid_q;
  pwt_idx_t                     load_idx_q;
  pwt_vec_t                     load_pred_q;
  pwt_vec_t                     load_pred_live;

  // Each variant takes only its own kind of extra entry: SF has no metadata writebacks and
  // MD no placeholders
  assign md_in     = HAS_MD && md_fire;
  assign hold_in   = HAS_HOLD && hold_valid;
  assign cancel_in = HAS_HOLD && cancel_valid;

  // Write stage: the accepted write, from the tracker or a metadata writeback, is compared
  // with the table in its acceptance cycle and applied in the next. The registered match also
  // takes the entry loaded by the write ahead of it. A placeholder placed in the acceptance
  // cycle counts as newer than the write, so the write does not take it over.
  assign acc_fire  = wr_fire || md_in;
  assign acc_line  = md_in ? md_line : wr_line;

  always_comb begin
    for (int e = 0; e < PWT_ENTRIES; e++) begin
      acc_match[e] = USED[e] && !is_free[e] && !free_vec[e] && (line_q[e] == acc_line);
    end
    if (in_fire && (in_line == acc_line)) begin
      acc_match = acc_match | wr_load_vec;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_wr_q    <= 1'b0;
      st_md_q    <= 1'b0;
      st_match_q <= '0;
    end else begin
      st_wr_q    <= wr_fire;
      st_md_q    <= md_in;
      st_match_q <= acc_fire ? acc_match : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (acc_fire) begin
      st_line_q    <= acc_line;
      st_slot_q    <= wr_slot;
      st_be_q      <= wr_be;
      st_md_meta_q <= md_meta;
      st_md_idx_q  <= md_idx;
    end
  end

  assign in_fire = st_wr_q || st_md_q;
  assign in_line = st_line_q;
  assign in_meta = st_md_q ? st_md_meta_q : st_wr_meta;
  assign in_meta_bad = st_wr_q && st_wr_meta_bad;
  assign in_state = dir_state_e'(in_meta[META_DATA_W-1-:$bits(dir_state_e)]);
  assign in_leaves_i = HAS_MD && st_wr_q && (in_state == DIR_I);

  // A queued entry that the staged write may combine with does not go to AW this cycle
  assign st_block = in_fire ? st_match_q : '0;

  // State decode and line compares
  always_comb begin
    for (int w = 0; w < MEM_WQ_ENTRIES; w++) begin
      wq_merging[w] = (wq_merge_cnt_q[w] != '0);
    end
    for (int e = 0; e < PWT_ENTRIES; e++) begin
      is_free[e] = (state_q[e] == PWT_FREE);
      is_hold[e] = (state_q[e] == PWT_HOLD);
      is_queued[e] = (state_q[e] == PWT_QUEUED);
      is_issued[e] = (state_q[e] == PWT_ISSUED);
      alloc_free[e] = USED[e] && is_free[e];
      merging[e] = has_wq_q[e] && wq_merging[wq_q[e]];
      rd_match[e] = USED[e] && !is_free[e] && (line_q[e] == rd_line);
      recheck_match[e] = USED[e] && !is_free[e] && (line_q[e] == recheck_line);
      cancel_match[e] = HAS_HOLD && USED[e] && is_hold[e] && (line_q[e] == cancel_line);
      aw_ready[e] = USED[e] && ((is_queued[e] && !pred_pending_q[e] && !merging[e])
          || (is_issued[e] && reissue_q[e]));
    end
  end

  // AW issue: a queued write whose older write to the line has its B and whose merges are done.
  // Readiness is registered and the pick goes to a register of its own, so the merge counts
  // and the round robin each end in flops. An entry in the pick register, or picked or
  // combined into this cycle, is not ready in the next.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= '0;
    end else begin
      ready_q <= aw_ready & ~combine_vec & ~pick_vec_q & ~(pick_load ? aw_grant : '0);
    end
  end

  assign aw_eligible = ready_q & ~st_block;

  wf_rr_arb #(
      .N(PWT_ENTRIES)
  ) u_aw_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (aw_eligible),
      .grant      (aw_grant),
      .grant_valid(aw_grant_valid),
      .advance    (pick_load)
  );

  // A write combining into the picked entry sends it back to wait for its merges
  assign pick_blocked = (pick_vec_q & st_block) != '0;
  assign aw_load = pick_valid_q && !pick_blocked && aw_room;
  assign pick_open = !pick_valid_q || aw_load || pick_blocked;
  assign pick_load = pick_open && aw_grant_valid;
  assign aw_load_vec = aw_load ? pick_vec_q : '0;
  assign aw_load_idx = pick_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_vec_q   <= '0;
    end else if (pick_open) begin
      pick_valid_q <= pick_load;
      pick_vec_q   <= pick_load ? aw_grant : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_load) begin
      pick_idx_q <= pwt_onehot_idx(aw_grant);
    end
  end

  // B is registered on entry and frees an issued entry
  assign b_fire = axi_home_bvalid && home_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= b_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (b_fire) begin
      b_id_q   <= axi_home_bid;
      b_resp_q <= axi_home_bresp;
    end
  end

  assign b_idx = b_id_q[PWT_IDX_W-1:0];
  assign b_hit         = b_valid_q && (AXI_ID_W'(b_idx) == b_id_q)
      && (32'(b_idx) < ENTRIES) && is_issued[b_idx] && !reissue_q[b_idx];
  assign b_err = (b_resp_q == AXI_RESP_SLVERR) || (b_resp_q == AXI_RESP_DECERR);

  // A failed write that memory's metadata depends on alone is sent once more and keeps holding
  // its line's reads and later writes until the retry's B
  assign b_retry = HAS_MD && b_hit && b_err && (wb_valid_q[b_idx] || leaves_i_q[b_idx])
      && !retried_q[b_idx];
  assign b_free = b_hit && !b_retry;
  assign free_b = b_free ? (pwt_vec_t'(1) << b_idx) : '0;
  assign retry_b = b_retry ? (pwt_vec_t'(1) << b_idx) : '0;

  // A write combines with the queued write of its line, else takes over the placeholder, else
  // gets a new entry
  assign wr_match = st_match_q;
  assign wr_queued_vec = wr_match & is_queued;
  assign wr_hold_vec = (HAS_HOLD && st_wr_q) ? (wr_match & is_hold) : '0;
  assign wr_pred_vec = wr_match & is_issued & ~free_b;
  assign wr_combine = in_fire && (wr_queued_vec != '0);
  assign wr_convert = st_wr_q && (wr_queued_vec == '0) && (wr_hold_vec != '0);
  assign wr_alloc = in_fire && (wr_queued_vec == '0) && (wr_hold_vec == '0);
  assign wr_queued_idx = pwt_onehot_idx(wr_queued_vec);
  assign wr_queued_wq = wq_q[wr_queued_idx];
  assign wr_hold_idx = pwt_onehot_idx(wr_hold_vec);
  assign wr_new_idx = pwt_lowest(alloc_free);

  always_comb begin
    wr_load_vec = '0;
    if (wr_convert) begin
      wr_load_vec[wr_hold_idx] = 1'b1;
    end
    if (wr_alloc) begin
      wr_load_vec[wr_new_idx] = 1'b1;
    end
  end

  assign combine_vec = wr_combine ? wr_queued_vec : '0;
  assign consume_vec = (wr_combine && st_wr_q) ? wr_hold_vec : '0;

  // A tracker write takes a write-queue entry unless it merges into a write that has one
  assign wq_take = st_wr_q && (!wr_combine || meta_only_q[wr_queued_idx]);
  assign wq_new = wq_lowest(~wq_busy_q);

  // Placeholders take free entries from the top, writes from the bottom
  assign hold_idx = pwt_highest(alloc_free);
  assign hold_vec = (hold_in && (alloc_free != '0)) ? (pwt_vec_t'(1) << hold_idx) : '0;
  assign cancel_vec = cancel_in ? (cancel_match & ~consume_vec & ~wr_load_vec) : '0;

  assign free_vec = free_b | consume_vec | cancel_vec;

  // Frees are passed on a cycle late as at most three indices, which the waiting reads compare
  // with their own. Each source frees at most one entry per cycle, because a line has at most
  // one placeholder.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < PWT_RELEASES; k++) begin
        release_q[k] <= '0;
      end
    end else begin
      release_q[0] <= '{valid: b_free, idx: b_idx};
      release_q[1] <= '{valid: consume_vec != '0, idx: wr_hold_idx};
      release_q[2] <= '{valid: cancel_vec != '0, idx: pwt_onehot_idx(cancel_vec)};
    end
  end

  // A new read only learns whether its line is pending. Which entry it waits on comes from the
  // registered lookup, so the table-wide compare feeds one bit into the read's first cycle.
  assign rd_live = rd_match & ~free_vec;
  assign rd_hit = (rd_live != '0);
  assign rd_same_cycle = (in_fire && (in_line == rd_line)) ||
      (acc_fire && (acc_line == rd_line)) || (hold_in && (hold_line == rd_line));
  assign stale_valid = st_md_q;
  assign stale_line = st_line_q;

  // The registered lookup may name an entry that frees in the cycle of the answer. The read
  // then sees that free among the releases of the next cycle, when it starts to wait.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recheck_live_q <= '0;
    end else begin
      recheck_live_q <= recheck_match & ~free_vec;
    end
  end

  assign recheck_hit = (recheck_live_q != '0);
  assign recheck_wait_idx = pwt_lowest(recheck_live_q);

  // Entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < PWT_ENTRIES; e++) begin
        state_q[e] <= PWT_FREE;
      end
    end else begin
      for (int e = 0; e < PWT_ENTRIES; e++) begin
        if (free_vec[e]) begin
          state_q[e] <= PWT_FREE;
        end else if (retry_b[e]) begin
          state_q[e] <= PWT_ISSUED;
        end else if (wr_load_vec[e]) begin
          state_q[e] <= PWT_QUEUED;
        end else if (hold_vec[e]) begin
          state_q[e] <= PWT_HOLD;
        end else if (aw_load_vec[e]) begin
          state_q[e] <= PWT_ISSUED;
        end
      end
    end
  end

  // Same-line order: a new entry is held back for one cycle while the older issued write of
  // its line, if any, is taken from the registered compare. This keeps the index search off
  // the write's acceptance cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_q <= 1'b0;
      load_pred_q  <= '0;
    end else begin
      load_valid_q <= (wr_load_vec != '0);
      load_pred_q  <= wr_pred_vec;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_load_vec != '0) begin
      load_idx_q <= wr_convert ? wr_hold_idx : wr_new_idx;
    end
  end

  assign load_pred_live = load_pred_q & ~free_b;

  // Only a B frees an issued write, so a waiting write compares its older write's index with
  // the B's
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_pending_q <= '0;
    end else begin
      for (int e = 0; e < PWT_ENTRIES; e++) begin
        if (wr_load_vec[e]) begin
          pred_pending_q[e] <= 1'b1;
        end else if (load_valid_q && (load_idx_q == pwt_idx_t'(e))) begin
          pred_pending_q[e] <= (load_pred_live != '0);
        end else if (pred_pending_q[e] && b_free && (pred_idx_q[e] == b_idx)) begin
          pred_pending_q[e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_valid_q) begin
      pred_idx_q[load_idx_q] <= pwt_onehot_idx(load_pred_live);
    end
  end

  // Writeback flags: a tracker write that meets a queued metadata-only write gives it a slot,
  // and a writeback that meets a queued write takes the entry over from an older writeback. The
  // newest data write decides whether the line leaves in I. A retry goes out without data.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_only_q <= '0;
      md_entry_q  <= '0;
      wb_valid_q  <= '0;
      leaves_i_q  <= '0;
      retried_q   <= '0;
      reissue_q   <= '0;
      has_wq_q    <= '0;
    end else begin
      for (int e = 0; e < PWT_ENTRIES; e++) begin
        if (wr_load_vec[e]) begin
          meta_only_q[e] <= st_md_q;
          md_entry_q[e]  <= st_md_q;
          wb_valid_q[e]  <= st_md_q;
          leaves_i_q[e]  <= in_leaves_i;
          retried_q[e]   <= 1'b0;
        end else if (combine_vec[e]) begin
          if (st_wr_q) begin
            meta_only_q[e] <= 1'b0;
            leaves_i_q[e]  <= in_leaves_i;
          end
          if (st_md_q) begin
            wb_valid_q[e] <= 1'b1;
          end
        end else if (retry_b[e]) begin
          meta_only_q[e] <= 1'b1;
          retried_q[e]   <= 1'b1;
        end
        if (retry_b[e]) begin
          reissue_q[e] <= 1'b1;
        end else if (aw_load_vec[e] || free_vec[e]) begin
          reissue_q[e] <= 1'b0;
        end

        // The write-queue entry passes to the W sequencer at AW
        if ((wr_load_vec[e] || combine_vec[e]) && wq_take) begin
          has_wq_q[e] <= 1'b1;
        end else if (wr_load_vec[e] || aw_load_vec[e]) begin
          has_wq_q[e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < PWT_ENTRIES; e++) begin
      if (HAS_MD && (wr_load_vec[e] || combine_vec[e]) && st_md_q) begin
        wb_idx_q[e] <= st_md_idx_q;
      end
      if (wr_load_vec[e]) begin
        line_q[e] <= in_line;
      end else if (hold_vec[e]) begin
        line_q[e] <= hold_line;
      end
      if ((wr_load_vec[e] || combine_vec[e]) && wq_take) begin
        wq_q[e] <= wq_new;
      end
    end
  end

  // Write queue: taken when the write enters the table, released once both beats are read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_busy_q <= '0;
      for (int w = 0; w < MEM_WQ_ENTRIES; w++) begin
        wq_merge_cnt_q[w] <= '0;
      end
    end else begin
      for (int w = 0; w < MEM_WQ_ENTRIES; w++) begin
        if (wq_take && (wq_new == wq_idx_t'(w))) begin
          wq_busy_q[w] <= 1'b1;
        end else if (wseq_done && (wseq_wq == wq_idx_t'(w))) begin
          wq_busy_q[w] <= 1'b0;
        end

        if ((merge_push && (wr_queued_wq == wq_idx_t'(w)))
            != (merge_done_valid && (merge_done_idx == wq_idx_t'(w)))) begin
          wq_merge_cnt_q[w] <= merge_push && (wr_queued_wq == wq_idx_t'(w))
              ? wq_merge_cnt_q[w] + 1'b1 : wq_merge_cnt_q[w] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < MEM_WQ_ENTRIES; w++) begin
      if (wq_take && (wq_new == wq_idx_t'(w))) begin
        wq_slot_q[w] <= st_slot_q;
      end
    end
  end

  // Byte enables per write-queue entry, one row each. A merge sets the newer write's bytes
  // through the write mask, so no read is needed. A parity bit could not follow such a write,
  // so a second file keeps a copy, written and read in the same cycles.
  logic    [63:0] be_rd_data;
  logic    [63:0] be_copy_rd_data;
  logic           be_wr_en;
  wq_idx_t        be_wr_addr;
  logic    [63:0] be_wr_data;
  logic    [63:0] be_wr_mask;
  logic           be_inject_eligible;
  logic           be_inject_take;

  assign be_wr_en = wq_take || merge_push;
  assign be_wr_addr = wq_take ? wq_new : wr_queued_wq;
  assign be_wr_data = wq_take ? st_be_q : '1;
  assign be_wr_mask = wq_take ? '1 : st_be_q;

  // Injection inverts bit 0 of the copy. A merge that leaves byte 0 alone cannot change the bit,
  // so it leaves the injection armed.
  assign be_inject_eligible = wq_take || (merge_push && st_be_q[0]);

  wf_inject_arm u_be_inject (
      .clk     (clk),
      .rst_n   (rst_n),
      .inject  (inject_be),
      .eligible(be_inject_eligible),
      .take    (be_inject_take)
  );

  wf_rf_64x64 #(
      .ROWS(MEM_WQ_ENTRIES)
  ) u_be_rf (
      .clk    (clk),
      .rd_en  (wseq_be_read),
      .rd_addr(wseq_wq),
      .rd_data(be_rd_data),
      .wr_en  (be_wr_en),
      .wr_addr(be_wr_addr),
      .wr_data(be_wr_data),
      .wr_mask(be_wr_mask)
  );

  wf_rf_64x64 #(
      .ROWS(MEM_WQ_ENTRIES)
  ) u_be_copy_rf (
      .clk    (clk),
      .rd_en  (wseq_be_read),
      .rd_addr(wseq_wq),
      .rd_data(be_copy_rd_data),
      .wr_en  (be_wr_en),
      .wr_addr(be_wr_addr),
      .wr_data(be_wr_data ^ 64'(be_inject_take)),
      .wr_mask(be_wr_mask)
  );

  // The first copy goes to W either way
  assign wseq_be = be_rd_data;
  assign wseq_be_bad = (be_rd_data != be_copy_rd_data);

  // Room is counted from acceptance, and given back when the staged write needs no entry, at B
  // and when a write's beats have been read
  assign pend_dec = st_wr_q && wr_combine;
  assign pend_b = b_free && !md_entry_q[b_idx];
  assign md_dec = st_md_q && wr_combine;
  assign md_b = b_free && md_entry_q[b_idx];
  assign wq_dec = st_wr_q && !wq_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_cnt_q <= '0;
      md_cnt_q   <= '0;
      wq_cnt_q   <= '0;
    end else begin
      pend_cnt_q <= pend_cnt_q + PEND_CNT_W'(wr_fire) - PEND_CNT_W'(pend_dec) - PEND_CNT_W'(pend_b);
      md_cnt_q <= md_cnt_q + MD_CNT_W'(md_in) - MD_CNT_W'(md_dec) - MD_CNT_W'(md_b);
      wq_cnt_q <= wq_cnt_q + WQ_CNT_W'(wr_fire) - WQ_CNT_W'(wq_dec) - WQ_CNT_W'(wseq_done);
    end
  end

  assign wr_room = (pend_cnt_q != PEND_CNT_W'(MEM_WR_PENDING))
      && (wq_cnt_q != WQ_CNT_W'(MEM_WQ_ENTRIES));
  assign md_room = HAS_MD && (md_cnt_q != MD_CNT_W'(MD_WB_ENTRIES));

  // Writeback reports: B of a write that carries one, or a writeback taken over by a newer one.
  // A data write without a writeback that failed on its retry reports its line instead.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_done_valid_q   <= 1'b0;
      md_merged_valid_q <= 1'b0;
      lost_valid_q      <= 1'b0;
    end else begin
      md_done_valid_q   <= HAS_MD && b_free && wb_valid_q[b_idx];
      md_merged_valid_q <= st_md_q && wr_combine && wb_valid_q[wr_queued_idx];
      lost_valid_q      <= HAS_MD && b_free && b_err && leaves_i_q[b_idx] && !wb_valid_q[b_idx];
    end
  end

  always_ff @(posedge clk) begin
    if (b_hit) begin
      md_done_q   <= '{idx: wb_idx_q[b_idx], failed: b_err};
      lost_line_q <= line_q[b_idx];
    end
    if (st_md_q) begin
      md_merged_idx_q <= wb_idx_q[wr_queued_idx];
    end
  end

  assign md_done_valid = md_done_valid_q;
  assign md_done = md_done_q;
  assign md_merged_valid = md_merged_valid_q;
  assign md_merged_idx = md_merged_idx_q;
  assign lost_valid = lost_valid_q;
  assign lost_line = lost_line_q;

  assign merge_push = wr_combine && st_wr_q && !meta_only_q[wr_queued_idx];
  assign merge_op = '{
          src_slot: st_slot_q,
          dst_slot: wq_slot_q[wr_queued_wq],
          be: st_be_q,
          dst_wq: wr_queued_wq
      };

  // AW register. SF loads it straight from the pick. MD reads the entry's metadata row as the
  // pick leaves, and the word is checked in a stage of its own before it is registered here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
    end else if (aw_fill || axi_home_awready) begin
      awvalid_q <= aw_fill;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fill) begin
      aw_idx_q       <= aw_fill_idx;
      aw_line_q      <= line_q[aw_fill_idx];
      aw_meta_only_q <= meta_only_q[aw_fill_idx];
    end
  end

  if (HAS_MD) begin : g_meta
    logic     [      63:0] meta_rd_data;
    logic     [META_W-1:0] meta_wr_word;
    logic                  meta_inject_take;
    logic     [META_W-1:0] meta_rd_code;
    logic                  meta_known_bad;
    md_meta_t              meta_fixed;
    logic     [META_W-1:0] meta_recoded;
    logic                  meta_single;
    logic                  meta_double;
    logic                  check_valid_q;
    pwt_idx_t              check_idx_q;
    logic     [META_W-1:0] awuser_q;
    err_evt_t              meta_err_q;

    // Injection inverts data bits 0 and 1 of the next row written, an uncorrectable pair
    wf_inject_arm u_meta_inject (
        .clk     (clk),
        .rst_n   (rst_n),
        .inject  (inject_meta),
        .eligible(in_fire),
        .take    (meta_inject_take)
    );

    assign meta_wr_word = in_meta ^ META_W'({2{meta_inject_take}});

    // A write into the table never meets the read of its entry, because a write combining into
    // the picked entry holds it back and an issued entry takes no writes
    wf_rf_128x64 #(
        .ROWS(PWT_ENTRIES)
    ) u_meta_rf (
        .clk    (clk),
        .rd_en  (aw_load),
        .rd_addr(aw_load_idx),
        .rd_data(meta_rd_data),
        .wr_en  (in_fire),
        .wr_addr(wr_combine ? wr_queued_idx : wr_new_idx),
        .wr_data(64'({in_meta_bad, meta_wr_word})),
        .wr_mask(64'({(META_W + 1) {1'b1}}))
    );

    // Check stage. The register file's output holds while the stage waits for the AW register.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        check_valid_q <= 1'b0;
      end else if (aw_load || aw_fill) begin
        check_valid_q <= aw_load;
      end
    end

    always_ff @(posedge clk) begin
      if (aw_load) begin
        check_idx_q <= aw_load_idx;
      end
    end

    assign aw_fill = check_valid_q && (!awvalid_q || axi_home_awready);
    assign aw_room = !check_valid_q || aw_fill;
    assign aw_fill_idx = check_idx_q;

    // A single-bit error is corrected and coded again. A double-bit error goes to memory as
    // read, so the line's next metadata read finds it uncorrectable. A word that the committed
    // state's check already logged as uncorrectable is marked in its row and goes out untouched,
    // because a third flipped bit would make it look correctable.
    assign meta_rd_code = meta_rd_data[META_W-1:0];
    assign meta_known_bad = meta_rd_data[META_W];

    wf_secded_dec #(
        .DATA_W(META_DATA_W)
    ) u_meta_dec (
        .code_in   (meta_rd_code),
        .data_out  (meta_fixed),
        .single_err(meta_single),
        .double_err(meta_double)
    );

    wf_secded_enc #(
        .DATA_W(META_DATA_W)
    ) u_meta_recode (
        .data_in (meta_fixed),
        .code_out(meta_recoded)
    );

    always_ff @(posedge clk) begin
      if (aw_fill) begin
        awuser_q <= (meta_double || meta_known_bad) ? meta_rd_code : meta_recoded;
      end
    end

    // Error log, one per word sent
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        meta_err_q <= '0;
      end else begin
        meta_err_q.hit             <= '0;
        meta_err_q.hit[ERR_DIR_CE] <= aw_fill && !meta_known_bad && meta_single;
        meta_err_q.hit[ERR_META]   <= aw_fill && !meta_known_bad && meta_double;
        if (aw_fill && !meta_known_bad && (meta_single || meta_double)) begin
          meta_err_q.line_addr <= line_q[check_idx_q];
          meta_err_q.agent     <= HOME_ID;
        end
      end
    end

    assign home_axi_awuser = awuser_q;
    assign meta_err = meta_err_q;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_meta;
    assign unused_meta = ^meta_rd_data[63:META_W+1];
    /* verilator lint_on UNUSEDSIGNAL */
  end else begin : g_no_meta
    assign aw_fill = aw_load;
    assign aw_room = !awvalid_q || axi_home_awready;
    assign aw_fill_idx = aw_load_idx;
    assign home_axi_awuser = '0;
    assign meta_err = '0;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_meta;
    assign unused_meta = ^in_meta ^ in_meta_bad ^ inject_meta;
    /* verilator lint_on UNUSEDSIGNAL */
  end

  assign home_axi_awvalid = awvalid_q;
  assign home_axi_awid = AXI_ID_W'(aw_idx_q);
  assign home_axi_awaddr = {aw_line_q, {LINE_OFS_W{1'b0}}};
  assign home_axi_awlen = aw_meta_only_q ? 8'd0 : 8'(BEATS - 1);
  assign home_axi_awsize = 3'($clog2(AXI_STRB_W));
  assign home_axi_awburst = 2'b01;
  assign home_axi_awcache = 4'b0011;
  assign home_axi_awprot = 3'b000;

  assign wseq_push = aw_fill;
  assign wseq_push_order = '{meta_only: meta_only_q[aw_fill_idx], wq: wq_q[aw_fill_idx]};
  assign wseq_slot = wq_slot_q[wseq_wq];

  assign home_axi_bready = run;
  assign b_err_valid = b_hit && b_err;
  assign b_err_line = line_q[b_idx];

endmodule
