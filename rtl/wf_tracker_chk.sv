// Assertions on the transaction tracker, bound into every wf_tracker
// The checker reads only the fields it checks, and its disable iff samples the asynchronous
// reset on the clock
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module wf_tracker_chk
  import wf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                              ing_trk_req_valid,
    input ing_req_t                          ing_trk_req,
    input logic         [    NUM_RPOOLS-1:0] trk_ing_room,
    input logic                              ing_trk_grant_valid,
    input req_pool_e                         ing_trk_grant_rpool,
    input logic                              trk_dir_req_valid,
    input dir_lookup_t                       trk_dir_req,
    input logic                              dir_trk_req_ready,
    input logic                              dir_res_valid,
    input dir_result_t                       dir_res,
    input logic                              dir_confirm_valid,
    input trk_id_t                           dir_confirm_id,
    input logic                              trk_dir_cmpl_valid,
    input trk_id_t                           trk_dir_cmpl_id,
    input logic                              snp_trk_done_valid,
    input snp_done_t                         snp_trk_done,
    input logic                              trk_mem_rd_valid,
    input mem_rd_req_t                       trk_mem_rd,
    input logic                              mem_trk_rd_ready,
    input logic                              trk_mem_drop_valid,
    input trk_id_t                           trk_mem_drop_id,
    input logic                              trk_mem_wr_valid,
    input mem_wr_req_t                       trk_mem_wr,
    input logic                              mem_trk_wr_ready,
    input logic                              mem_trk_rdata_valid,
    input mem_trk_evt_t                      mem_trk_rdata,
    input logic                              mem_trk_rd_done_valid,
    input trk_id_t                           mem_trk_rd_done_id,
    input logic                              mem_trk_wr_held_valid,
    input trk_id_t                           mem_trk_wr_held_id,
    input logic                              mem_trk_wr_free_valid,
    input trk_id_t                           mem_trk_wr_free_id,
    input logic                              evc_trk_kill_valid,
    input line_addr_t                        evc_trk_kill_line,
    input logic         [EVC_HELD_CNT_W-1:0] trk_dir_evc_held,
    input trk_id_t                           trk_dir_evc_id,
    input logic                              dir_trk_evc_valid,
    input evict_req_t                        dir_trk_evc,
    input logic                              evc_trk_rel_valid,
    input trk_id_t                           evc_trk_rel_id,
    input logic                              ing_dat_done_valid,
    input dat_done_t                         ing_dat_done,
    input logic                              trk_egr_dat_valid,
    input dat_rsp_req_t                      trk_egr_dat,
    input logic                              egr_trk_dat_ready,
    input logic                              egr_trk_dat_sent_valid,
    input trk_id_t                           egr_trk_dat_sent_id,
    input logic                              trk_egr_rsp_valid,
    input rsp_msg_t                          trk_egr_rsp,
    input logic                              egr_trk_rsp_ready,
    input logic         [     TRK_CNT_W-1:0] trk_ras_active,

    // Internal state
    input trk_vec_t                    ent_valid,
    input trk_vec_t                    ent_head,
    input trk_vec_t                    ent_committed,
    input trk_vec_t                    ent_prov,
    input trk_vec_t                    ent_completed,
    input trk_vec_t                    ent_succ_valid,
    input trk_vec_t                    ent_rd_busy,
    input trk_vec_t                    ent_evc,
    input req_opcode_e                 ent_opcode      [TRK_ENTRIES],
    input trk_vec_t                    held_vec_q,
    input trk_id_t                     held_id_q       [   EVC_HELD],
    input trk_vec_t                    hold_vec,
    input logic                        hold_take,
    input trk_id_t                     ent_succ        [TRK_ENTRIES],
    input line_addr_t                  ent_line        [TRK_ENTRIES],
    input trk_id_t                     free_id_q,
    input logic                        free_any_q,
    input logic                        alloc_head,
    input line_addr_t                  alloc_line,
    input trk_vec_t                    link_vec,
    input trk_vec_t                    wake_vec,
    input trk_vec_t                    cmpl_take,
    input trk_vec_t                    cand_cmpl,
    input trk_vec_t                    lk_take,
    input trk_vec_t                    rd_take,
    input trk_vec_t                    wr_take,
    input trk_vec_t                    dat_take,
    input trk_vec_t                    rsp_take,
    input trk_vec_t                    atm_take,
    input logic                        rel_valid,
    input trk_id_t                     rel_id,
    input logic                        evc_free_valid_q,
    input trk_id_t                     evc_free_id_q,
    input logic        [TRK_CNT_W-1:0] pool_used       [  NUM_POOLS],
    input logic        [TRK_CNT_W-1:0] pool_grant_rsv  [ NUM_RPOOLS],
    input logic        [TRK_CNT_W-1:0] pool_grant_shr  [ NUM_RPOOLS],
    input trk_vec_t                    ent_unlinked,
    input logic                        defer_valid,
    input trk_id_t                     defer_id,
    input line_addr_t                  defer_line,
    input trk_vec_t                    defer_link_vec
);

  localparam int unsigned N = TRK_ENTRIES;
  localparam int unsigned SUM_W = TRK_CNT_W + 2;

  // Shadow allocation order and predecessors
  logic [31:0] seq_q[N];
  trk_id_t pred_q[N];
  logic [31:0] alloc_count_q;

  // Per-cycle invariants computed over the array
  logic head_conflict;
  logic wake_not_oldest;
  logic link_not_youngest;
  logic chain_broken;
  logic kill_committed;
  logic [SUM_W-1:0] shared_claim;
  logic [SUM_W-1:0] used_total;
  logic [TRK_CNT_W:0] valid_count;
  trk_vec_t in_progress;
  logic [2:0] link_count;
  trk_id_t wake_id;
  logic [TRK_CNT_W:0] held_count;
  logic held_ids_listed;
  trk_vec_t answered_q;

  // Shadow of each entry's commit and of the events since, for the Victim, Upgrade and
  // holders-unknown rules
  trk_vec_t sh_pull_q;
  trk_vec_t sh_mem_write_q;
  trk_vec_t sh_hu_q;
  trk_vec_t sh_upgrade_q;
  trk_vec_t sh_snp_done_q;
  trk_vec_t sh_snp_dirty_q;
  trk_vec_t sh_wr_q;
  trk_vec_t sh_held_q;
  logic [BEATS-1:0] sh_beats_q[N];
  trk_id_t rsp_id;
  logic rsp_final;
  trk_id_t held_second_id;

  // Order is the order of linking. An I/O write linked late takes its number then, ahead of
  // the allocation in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_count_q <= '0;
      seq_q <= '{default: '0};
      pred_q <= '{default: '0};
    end else begin
      alloc_count_q <= alloc_count_q + 32'(defer_valid) + 32'(ing_trk_req_valid);
      if (defer_valid) begin
        seq_q[defer_id] <= alloc_count_q;
        for (int i = 0; i < N; i++) begin
          if (defer_link_vec[i]) begin
            pred_q[defer_id] <= TRK_ID_W'(i);
          end
        end
      end
      if (ing_trk_req_valid) begin
        seq_q[free_id_q] <= alloc_count_q + 32'(defer_valid);
        for (int i = 0; i < N; i++) begin
          if (link_vec[i]) begin
            pred_q[free_id_q] <= TRK_ID_W'(i);
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_pull_q <= '0;
      sh_mem_write_q <= '0;
      sh_hu_q <= '0;
      sh_upgrade_q <= '0;
      sh_snp_done_q <= '0;
      sh_snp_dirty_q <= '0;
      sh_wr_q <= '0;
      sh_held_q <= '0;
      sh_beats_q <= '{default: '0};
    end else begin
      for (int i = 0; i < N; i++) begin
        if ((ing_trk_req_valid && free_id_q == TRK_ID_W'(i))
            || (dir_trk_evc_valid && dir_trk_evc.trk_id == TRK_ID_W'(i))) begin
          sh_pull_q[i] <= 1'b0;
          sh_mem_write_q[i] <= 1'b0;
          sh_hu_q[i] <= 1'b0;
          sh_upgrade_q[i] <= 1'b0;
        end
      end
      if (dir_res_valid) begin
        sh_pull_q[dir_res.trk_id] <= dir_res.pull;
        sh_mem_write_q[dir_res.trk_id] <= dir_res.mem_write;
        sh_hu_q[dir_res.trk_id] <= dir_res.holders_unknown;
        sh_upgrade_q[dir_res.trk_id] <= dir_res.opcode == REQ_UPGRADE;
        sh_snp_done_q[dir_res.trk_id] <= 1'b0;
        sh_snp_dirty_q[dir_res.trk_id] <= 1'b0;
        sh_wr_q[dir_res.trk_id] <= 1'b0;
        sh_held_q[dir_res.trk_id] <= 1'b0;
        sh_beats_q[dir_res.trk_id] <= '0;
      end
      if (snp_trk_done_valid) begin
        sh_snp_done_q[snp_trk_done.trk_id]  <= 1'b1;
        sh_snp_dirty_q[snp_trk_done.trk_id] <= snp_trk_done.dirty;
      end
      if (trk_mem_wr_valid && mem_trk_wr_ready) begin
        sh_wr_q[trk_mem_wr.trk_id] <= 1'b1;
      end
      if (mem_trk_wr_held_valid) begin
        sh_held_q[mem_trk_wr_held_id] <= 1'b1;
      end
      if (ing_dat_done_valid && ing_dat_done.opcode == DAT_WR_DATA) begin
        sh_beats_q[ing_dat_done.trk_id][ing_dat_done.beat] <= 1'b1;
      end
    end
  end

  assign held_second_id = held_id_q[1];
  assign rsp_id = trk_egr_rsp.home_txn;
  assign rsp_final = trk_egr_rsp_valid && (trk_egr_rsp.opcode != RSP_DATA_PULL)
      && (trk_egr_rsp.opcode != RSP_ERR);

  always_comb begin
    held_count = '0;
    held_ids_listed = 1'b1;
    for (int i = 0; i < N; i++) begin
      if (held_vec_q[i]) begin
        held_count = held_count + 1'b1;
      end
    end
    for (int k = 0; k < int'(EVC_HELD); k++) begin
      if (k < int'(trk_dir_evc_held) && !held_vec_q[held_id_q[k]]) begin
        held_ids_listed = 1'b0;
      end
    end
  end

  always_comb begin
    in_progress = ent_valid & ent_head & ~ent_completed & ~cand_cmpl;
    head_conflict = 1'b0;
    wake_not_oldest = 1'b0;
    link_not_youngest = 1'b0;
    chain_broken = 1'b0;
    kill_committed = 1'b0;
    link_count = '0;
    wake_id = '0;
    valid_count = '0;
    for (int i = 0; i < N; i++) begin
      if (wake_vec[i]) begin
        wake_id = TRK_ID_W'(i);
      end
      if (link_vec[i]) begin
        link_count = link_count + 1'b1;
      end
      if (ent_valid[i]) begin
        valid_count = valid_count + 1'b1;
      end
    end
    for (int j = 0; j < N; j++) begin
      // A new head while its line already has one in progress
      if (ing_trk_req_valid && alloc_head && in_progress[j] && ent_line[j] == alloc_line) begin
        head_conflict = 1'b1;
      end
      if (wake_vec != '0 && j != int'(wake_id) && in_progress[j]
          && ent_line[j] == ent_line[wake_id]) begin
        head_conflict = 1'b1;
      end
      // The woken entry must be the oldest unanswered entry of its line
      if (wake_vec != '0 && j != int'(wake_id) && ent_valid[j] && !ent_completed[j]
          && !ent_unlinked[j] && !cand_cmpl[j] && ent_line[j] == ent_line[wake_id]
          && seq_q[j] < seq_q[wake_id]) begin
        wake_not_oldest = 1'b1;
      end
      // A new entry links behind the youngest unanswered entry of its line
      // Behind a late link of the same line, a_chain_linked checks the new entry instead
      if (link_vec != '0 && ent_valid[j] && !ent_completed[j] && !cand_cmpl[j]
          && !ent_unlinked[j] && ent_line[j] == alloc_line
          && !(defer_valid && defer_line == alloc_line)) begin
        for (int t = 0; t < N; t++) begin
          if (link_vec[t] && (seq_q[j] > seq_q[t] || ent_line[t] != alloc_line)) begin
            link_not_youngest = 1'b1;
          end
        end
      end
      // A late link also goes behind the youngest
      if (defer_link_vec != '0 && ent_valid[j] && !ent_completed[j] && !cand_cmpl[j]
          && !ent_unlinked[j] && ent_line[j] == defer_line) begin
        for (int t = 0; t < N; t++) begin
          if (defer_link_vec[t] && (seq_q[j] > seq_q[t] || ent_line[t] != defer_line)) begin
            link_not_youngest = 1'b1;
          end
        end
      end
      // An eviction never takes a line whose transaction has passed commit. An answered entry
      // waiting for its completion pick is left out, because its line may already have a new
      // head whose own writeback names it.
      if (evc_trk_kill_valid && ent_valid[j] && ent_committed[j] && !ent_prov[j]
          && !ent_completed[j] && !cand_cmpl[j] && ent_line[j] == evc_trk_kill_line) begin
        kill_committed = 1'b1;
      end
      // A waiting entry hangs off a live predecessor that points back at it
      if (ent_valid[j] && !ent_evc[j] && !ent_head[j] && !ent_unlinked[j] && !wake_vec[j]) begin
        if (!ent_valid[pred_q[j]] || ent_completed[pred_q[j]] || !ent_succ_valid[pred_q[j]]
            || ent_succ[pred_q[j]] != TRK_ID_W'(j) || ent_line[pred_q[j]] != ent_line[j]) begin
          chain_broken = 1'b1;
        end
      end
    end
    shared_claim = SUM_W'(pool_used[POOL_SHARED]);
    used_total   = '0;
    for (int p = 0; p < NUM_RPOOLS; p++) begin
      shared_claim = shared_claim + SUM_W'(pool_grant_shr[p]);
    end
    for (int p = 0; p < NUM_POOLS; p++) begin
      used_total = used_total + SUM_W'(pool_used[p]);
    end
  end

  // Allocation
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_trk_req_valid |-> free_any_q && !ent_valid[free_id_q] && !held_vec_q[free_id_q]);
  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_trk_req_valid && !ing_trk_req.msg.granted |-> trk_ing_room[ing_trk_req.rpool]);
  a_alloc_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_trk_req_valid && ing_trk_req.msg.granted
      |-> (pool_grant_rsv[ing_trk_req.rpool] + pool_grant_shr[ing_trk_req.rpool]) != '0);
  a_grant_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_trk_grant_valid |-> trk_ing_room[ing_trk_grant_rpool]);
  // Room counts one claim per cycle, so a grant never comes with an admission on room
  a_grant_not_with_admit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ing_trk_grant_valid && ing_trk_req_valid && !ing_trk_req.msg.granted));

  // Pools
  a_pool_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_used[POOL_VICTIM] + pool_grant_rsv[RPOOL_VICTIM] <= TRK_CNT_W'(RSV_VICTIM));
  a_pool_io0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_used[POOL_IO0] + pool_grant_rsv[RPOOL_IO0] <= TRK_CNT_W'(RSV_IO));
  a_pool_io1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_used[POOL_IO1] + pool_grant_rsv[RPOOL_IO1] <= TRK_CNT_W'(RSV_IO));
  a_pool_evict :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_used[POOL_EVICT] <= TRK_CNT_W'(RSV_EVICT));
  a_pool_coh_no_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) pool_grant_rsv[RPOOL_COH] == '0);
  a_pool_shared :
  assert property (@(posedge clk) disable iff (!rst_n) shared_claim <= SUM_W'(POOL_SHARED_SIZE));
  a_pool_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      used_total == SUM_W'(valid_count) + SUM_W'(held_count)
      && trk_ras_active == TRK_CNT_W'(valid_count));

  // Chains
  a_one_head_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !head_conflict);
  a_wake_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !wake_not_oldest);
  a_link_at_tail :
  assert property (@(posedge clk) disable iff (!rst_n) link_count <= 3'd1 && !link_not_youngest);
  a_chain_linked :
  assert property (@(posedge clk) disable iff (!rst_n) !chain_broken);
  // An answered entry is out of the chain search before its completion pick, so it must stay
  // answered and send nothing more until the pick takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answered_q <= '0;
    end else begin
      answered_q <= cand_cmpl & ~cmpl_take;
    end
  end

  a_answered_until_completion :
  assert property (@(posedge clk) disable iff (!rst_n) (answered_q & ~cand_cmpl) == '0);
  a_answered_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cand_cmpl & (lk_take | rd_take | wr_take | dat_take | rsp_take | atm_take)) == '0);
  a_answered_not_linked :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((link_vec | defer_link_vec) & cand_cmpl) == '0);
  a_wake_on_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      wake_vec != '0 |-> cmpl_take != '0 && (wake_vec & ent_head) == '0);

  // Commit, completion and release
  a_res_for_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_res_valid |-> ent_valid[dir_res.trk_id] && ent_head[dir_res.trk_id]
      && (!ent_committed[dir_res.trk_id] || ent_prov[dir_res.trk_id]));
  a_confirm_prov :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_confirm_valid |-> ent_valid[dir_confirm_id] && ent_prov[dir_confirm_id]
      && !(dir_res_valid && (dir_res.trk_id == dir_confirm_id)));
  a_prov_holds_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_egr_dat_valid |-> !ent_prov[trk_egr_dat.slot]);
  a_prov_not_completed :
  assert property (@(posedge clk) disable iff (!rst_n) (cmpl_take & ent_prov) == '0);
  a_cmpl_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmpl_take & ~(ent_valid & ent_committed & ~ent_completed)) == '0);
  a_cmpl_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cmpl_take));
  a_cmpl_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_dir_cmpl_valid |-> ent_valid[trk_dir_cmpl_id] && ent_completed[trk_dir_cmpl_id]);
  a_release_after_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid |-> ent_valid[rel_id] && ent_completed[rel_id] && !ent_rd_busy[rel_id]);

  // Events from other units name live entries
  a_snp_done_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_trk_done_valid |-> ent_valid[snp_trk_done.trk_id] && ent_committed[snp_trk_done.trk_id]);
  a_rdata_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_trk_rdata_valid |-> ent_valid[mem_trk_rdata.trk_id] && ent_rd_busy[mem_trk_rdata.trk_id]);
  a_rd_done_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_trk_rd_done_valid |-> ent_valid[mem_trk_rd_done_id] && ent_rd_busy[mem_trk_rd_done_id]);
  a_wr_held_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_trk_wr_held_valid |-> ent_valid[mem_trk_wr_held_id]);
  a_wr_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_trk_wr_free_valid |-> ent_valid[mem_trk_wr_free_id]);
  a_dat_sent_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      egr_trk_dat_sent_valid |-> ent_valid[egr_trk_dat_sent_id]
      && ent_committed[egr_trk_dat_sent_id] && !ent_completed[egr_trk_dat_sent_id]);
  a_kill_before_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !kill_committed);

  // Outbound requests name live entries
  a_rd_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_mem_rd_valid |-> ent_valid[trk_mem_rd.trk_id] && ent_rd_busy[trk_mem_rd.trk_id]);
  a_drop_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_mem_drop_valid |-> ent_valid[trk_mem_drop_id] && ent_rd_busy[trk_mem_drop_id]);
  a_wr_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_mem_wr_valid |-> ent_valid[trk_mem_wr.trk_id] && ent_committed[trk_mem_wr.trk_id]);
  a_dat_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_egr_dat_valid |-> ent_valid[trk_egr_dat.slot] && ent_committed[trk_egr_dat.slot]);
  a_lookup_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_dir_req_valid |-> ent_valid[trk_dir_req.trk_id] && ent_head[trk_dir_req.trk_id]
      && (!ent_committed[trk_dir_req.trk_id] || ent_prov[trk_dir_req.trk_id]));

  // Entries held for evictions
  a_held_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_dir_evc_held <= EVC_HELD_CNT_W'(EVC_HELD)
      && held_count == (TRK_CNT_W + 1)'(trk_dir_evc_held) && held_ids_listed);
  a_held_free :
  assert property (@(posedge clk) disable iff (!rst_n) (held_vec_q & ent_valid) == '0);
  a_hold_one :
  assert property (@(posedge clk) disable iff (!rst_n) hold_take |-> $onehot(
      hold_vec
  ) && (hold_vec & (ent_valid | held_vec_q)) == '0 && !(ing_trk_req_valid && hold_vec[free_id_q]));
  a_evc_take_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_trk_evc_valid |-> trk_dir_evc_held != '0 && dir_trk_evc.trk_id == trk_dir_evc_id);
  a_evc_refill :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_trk_evc_valid && trk_dir_evc_held == EVC_HELD_CNT_W'(EVC_HELD)
      |=> trk_dir_evc_held != '0 && trk_dir_evc_id == $past(
      held_second_id
  ));
  a_evc_rel_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      evc_trk_rel_valid |-> ent_valid[evc_trk_rel_id] && ent_evc[evc_trk_rel_id]);
  a_evc_free_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      evc_trk_rel_valid |=> evc_free_valid_q && evc_free_id_q == $past(
      evc_trk_rel_id
  ));
  a_evc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      evc_free_valid_q |-> ent_valid[evc_free_id_q] && ent_evc[evc_free_id_q]);
  a_evc_freed :
  assert property (@(posedge clk) disable iff (!rst_n) evc_free_valid_q |=> !ent_valid[$past(
      evc_free_id_q
  )]);
  a_rel_pick_requests :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid |-> !ent_evc[rel_id]);

  // Eviction entries stay out of chains, lookups and every flow
  a_evc_not_chained :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((link_vec | wake_vec | cmpl_take) & ent_evc) == '0);
  a_evc_no_flow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(trk_mem_rd_valid && ent_evc[trk_mem_rd.trk_id])
      && !(trk_mem_wr_valid && ent_evc[trk_mem_wr.trk_id])
      && !(trk_egr_dat_valid && ent_evc[trk_egr_dat.slot])
      && !(trk_egr_rsp_valid && ent_evc[trk_egr_rsp.home_txn])
      && !(trk_dir_req_valid && ent_evc[trk_dir_req.trk_id]));

  // Final responses name the row they answer
  a_rsp_opcode :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_final |-> ((trk_egr_rsp.opcode == RSP_UPG_ACK || trk_egr_rsp.opcode == RSP_UPG_FAIL)
      == (ent_opcode[rsp_id] == REQ_UPGRADE))
      && ((trk_egr_rsp.opcode == RSP_VIC_ACK) == (ent_opcode[rsp_id] inside {REQ_VICTIM_CLEAN,
      REQ_VICTIM_DIRTY})));
  a_upg_no_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(trk_egr_dat_valid && sh_upgrade_q[trk_egr_dat.slot])
      && !(trk_mem_rd_valid && sh_upgrade_q[trk_mem_rd.trk_id]));

  // A pulled Victim line is written once both beats are in, and VIC_ACK waits until it is held
  a_pull_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_mem_wr_valid && sh_pull_q[trk_mem_wr.trk_id] |-> sh_beats_q[trk_mem_wr.trk_id] == '1);
  a_final_after_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_final && (sh_mem_write_q[rsp_id] || sh_snp_dirty_q[rsp_id] || sh_wr_q[rsp_id])
      |-> sh_wr_q[rsp_id] && sh_held_q[rsp_id]);

  // Holders unknown: no grant, answer or memory read before the last snoop answer, and no read
  // once an answer brought the line dirty
  a_hu_hold_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(trk_egr_dat_valid && sh_hu_q[trk_egr_dat.slot] && !sh_snp_done_q[trk_egr_dat.slot])
      && !(rsp_final && sh_hu_q[rsp_id] && !sh_snp_done_q[rsp_id]));
  a_hu_read_after_answers :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_mem_rd_valid && !trk_mem_rd.spec && sh_hu_q[trk_mem_rd.trk_id]
      |-> sh_snp_done_q[trk_mem_rd.trk_id] && !sh_snp_dirty_q[trk_mem_rd.trk_id]);
  a_hu_write_dirty :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_mem_wr_valid && sh_hu_q[trk_mem_wr.trk_id] && !sh_pull_q[trk_mem_wr.trk_id]
      |-> sh_snp_dirty_q[trk_mem_wr.trk_id]);

  // Handshakes hold until taken
  a_lookup_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_dir_req_valid && !dir_trk_req_ready |=> trk_dir_req_valid && $stable(
      trk_dir_req
  ));
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_mem_rd_valid && !mem_trk_rd_ready |=> trk_mem_rd_valid && $stable(
      trk_mem_rd
  ));
  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_mem_wr_valid && !mem_trk_wr_ready |=> trk_mem_wr_valid && $stable(
      trk_mem_wr
  ));
  a_dat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_egr_dat_valid && !egr_trk_dat_ready |=> trk_egr_dat_valid && $stable(
      trk_egr_dat
  ));
  a_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_egr_rsp_valid && !egr_trk_rsp_ready |=> trk_egr_rsp_valid && $stable(
      trk_egr_rsp
  ));

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind wf_tracker wf_tracker_chk u_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ing_trk_req_valid     (ing_trk_req_valid),
    .ing_trk_req           (ing_trk_req),
    .trk_ing_room          (trk_ing_room),
    .ing_trk_grant_valid   (ing_trk_grant_valid),
    .ing_trk_grant_rpool   (ing_trk_grant_rpool),
    .trk_dir_req_valid     (trk_dir_req_valid),
    .trk_dir_req           (trk_dir_req),
    .dir_trk_req_ready     (dir_trk_req_ready),
    .dir_res_valid         (dir_res_valid),
    .dir_res               (dir_res),
    .dir_confirm_valid     (dir_confirm_valid),
    .dir_confirm_id        (dir_confirm_id),
    .trk_dir_cmpl_valid    (trk_dir_cmpl_valid),
    .trk_dir_cmpl_id       (trk_dir_cmpl_id),
    .snp_trk_done_valid    (snp_trk_done_valid),
    .snp_trk_done          (snp_trk_done),
    .trk_mem_rd_valid      (trk_mem_rd_valid),
    .trk_mem_rd            (trk_mem_rd),
    .mem_trk_rd_ready      (mem_trk_rd_ready),
    .trk_mem_drop_valid    (trk_mem_drop_valid),
    .trk_mem_drop_id       (trk_mem_drop_id),
    .trk_mem_wr_valid      (trk_mem_wr_valid),
    .trk_mem_wr            (trk_mem_wr),
    .mem_trk_wr_ready      (mem_trk_wr_ready),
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
    .ing_dat_done_valid    (ing_dat_done_valid),
    .ing_dat_done          (ing_dat_done),
    .trk_egr_dat_valid     (trk_egr_dat_valid),
    .trk_egr_dat           (trk_egr_dat),
    .egr_trk_dat_ready     (egr_trk_dat_ready),
    .egr_trk_dat_sent_valid(egr_trk_dat_sent_valid),
    .egr_trk_dat_sent_id   (egr_trk_dat_sent_id),
    .trk_egr_rsp_valid     (trk_egr_rsp_valid),
    .trk_egr_rsp           (trk_egr_rsp),
    .egr_trk_rsp_ready     (egr_trk_rsp_ready),
    .trk_ras_active        (trk_ras_active),
    .ent_valid             (ent_valid),
    .ent_head              (ent_head),
    .ent_committed         (ent_committed),
    .ent_prov              (ent_prov),
    .ent_completed         (ent_completed),
    .ent_succ_valid        (ent_succ_valid),
    .ent_rd_busy           (ent_rd_busy),
    .ent_evc               (ent_evc),
    .ent_opcode            (ent_opcode),
    .held_vec_q            (held_vec_q),
    .held_id_q             (held_id_q),
    .hold_vec              (hold_vec),
    .hold_take             (hold_take),
    .ent_succ              (ent_succ),
    .ent_line              (ent_line),
    .free_id_q             (free_id_q),
    .free_any_q            (free_any_q),
    .alloc_head            (alloc_head),
    .alloc_line            (alloc_line),
    .link_vec              (link_vec),
    .wake_vec              (wake_vec),
    .cmpl_take             (cmpl_take),
    .cand_cmpl             (cand_cmpl),
    .lk_take               (lk_take),
    .rd_take               (rd_take),
    .wr_take               (wr_take),
    .dat_take              (dat_take),
    .rsp_take              (rsp_take),
    .atm_take              (atm_take),
    .rel_valid             (rel_valid),
    .rel_id                (rel_id),
    .evc_free_valid_q      (evc_free_valid_q),
    .evc_free_id_q         (evc_free_id_q),
    .pool_used             (pool_used),
    .pool_grant_rsv        (pool_grant_rsv),
    .pool_grant_shr        (pool_grant_shr),
    .ent_unlinked          (ent_unlinked),
    .defer_valid           (io_trk_link_valid),
    .defer_id              (io_trk_link_id),
    .defer_line            (defer_line),
    .defer_link_vec        (defer_link_vec)
);
