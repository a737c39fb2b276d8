// Directory pipeline: one lookup per cycle through four stages over the banked SF array.
// D0 takes a chain head, or a replay in a cycle no head uses, and reads its row, D1 corrects the
// row and takes the newest queued copy of the set, D2 merges the row written by the lookup just
// ahead, decides and picks a way, and D3 encodes the new row into the write queue and reports
// the result.
// A miss in a full set takes the pseudo-LRU victim among ways that are not busy and hands the
// old entry to the eviction engine at D3, or parks when no way or eviction slot is free. A
// lookup whose line is being evicted parks until the eviction completes. After reset every row
// is swept to invalid before the first lookup is taken.
module wf_dir_pipe
  import wf_pkg::*;
#(
    parameter variant_e VARIANT = VAR_SF
) (
    input logic clk,
    input logic rst_n,

    input  logic        trk_dir_req_valid,
    input  dir_lookup_t trk_dir_req,
    output logic        dir_trk_req_ready,
    input  logic        trk_dir_cmpl_valid,
    input  trk_id_t     trk_dir_cmpl_id,
    input  logic        snp_dir_stall,

    // Parked lookup whose row failed its check, to be issued again
    output logic    dir_trk_reissue_valid,
    output trk_id_t dir_trk_reissue_id,

    input  logic       [EVC_HELD_CNT_W-1:0] trk_dir_evc_held,
    input  trk_id_t                         trk_dir_evc_id,
    output logic                            dir_trk_evc_valid,
    output evict_req_t                      dir_trk_evc,
    output logic                            dir_evc_park_valid,
    output line_addr_t                      dir_evc_park_line,
    output line_addr_t                      dir_evc_look_line,
    input  logic                            evc_dir_look_hit,
    input  logic       [     EVC_CNT_W-1:0] evc_dir_free,
    input  logic                            evc_dir_done_valid,
    input  sf_set_t                         evc_dir_done_set,

    output logic        dir_res_valid,
    output dir_result_t dir_res,
    output logic        dir_ing_init_done,

    input logic      mem_dir_meta_valid,
    input mem_meta_t mem_dir_meta,

    input  cfg_t      cfg,
    output err_evt_t  dir_ras_err,
    output err_evt_t  dir_park_ras_err,
    output perf_vec_t dir_perf
);

  localparam int unsigned WQ_DEPTH = 4;
  localparam int unsigned WQ_CNT_W = $clog2(WQ_DEPTH + 1);
  localparam int unsigned NUM_WAKE = 3;
  localparam int unsigned ROW_PAD_W = SF_ROW_W - SF_ROW_USED_W;

  // Init sweep
  logic                            init_done_q;
  logic        [SF_ROW_ADDR_W-1:0] sweep_row_q;

  // D0
  logic                            replay_valid;
  dir_lookup_t                     replay_lookup;
  logic                            replay_urgent;
  logic                            replay_take;
  logic                            can_take_d0;
  logic                            req_take_d0;
  logic                            valid_d0;
  dir_lookup_t                     lookup_d0;
  sf_set_t                         set_d0;

  // RAM and write queue
  logic        [    DIR_BANKS-1:0] ram_wr_bank_en;
  logic        [SF_ROW_ADDR_W-1:0] ram_wr_row;
  logic        [     SF_ROW_W-1:0] ram_wr_data;
  logic        [     SF_ROW_W-1:0] ram_rd_data;
  logic                            wq_push;
  logic        [SF_ROW_USED_W-1:0] wq_push_code;
  logic                            wq_drain_valid;
  logic        [   DIR_BANK_W-1:0] wq_drain_bank;
  logic        [SF_ROW_ADDR_W-1:0] wq_drain_row;
  logic        [SF_ROW_USED_W-1:0] wq_drain_code;
  logic                            wq_look_hit;
  logic        [SF_ROW_USED_W-1:0] wq_look_code;
  logic                            wq_full;
  logic        [     WQ_CNT_W-1:0] wq_count;

  // D1
  logic                            valid_d1;
  dir_lookup_t                     lookup_d1;
  sf_set_t                         set_d1;
  logic                            replay_d1;
  sf_way_vec_t                     table_busy_d1;
  logic                            table_parked_d1;
  sf_entry_t   [      SF_WAYS-1:0] entry_d1;
  sf_rowmeta_t                     meta_d1;
  logic                            single_err_d1;
  sf_way_vec_t                     entry_double_err_d1;
  logic                            meta_double_err_d1;
  sf_way_vec_t                     busy_d1;
  logic                            parked_d1;
  logic                            ahead_same_set_d1;
  logic                            woken_d1;
  logic                            evc_done_d1;

  // D2
  logic                            valid_d2;
  dir_lookup_t                     lookup_d2;
  sf_set_t                         set_d2;
  logic                            replay_d2;
  sf_entry_t   [      SF_WAYS-1:0] entry_d2;
  sf_rowmeta_t                     meta_d2;
  logic                            single_err_d2;
  sf_way_vec_t                     entry_double_err_d2;
  logic                            meta_double_err_d2;
  sf_way_vec_t                     busy_d2;
  logic                            parked_d2;
  logic                            ahead_same_set_d2;
  logic                            woken_d2;
  logic                            evc_hit_d2;

  sf_tag_t                         tag_d2;
  logic                            use_ahead_d2;
  sf_entry_t   [      SF_WAYS-1:0] row_entry_d2;
  sf_rowmeta_t                     row_meta_d2;
  sf_way_vec_t                     way_valid_d2;
  sf_way_vec_t                     match_d2;
  sf_way_vec_t                     ue_way_d2;
  logic                            ue_meta_d2;
  logic                            ce_d2;
  logic                            ue_d2;
  logic                            hit_d2;
  sf_way_t                         hit_way_d2;
  sf_entry_t                       prev_entry_d2;
  sf_way_vec_t                     busy_all_d2;
  logic        [    SF_PLRU_W-1:0] plru_base_d2;
  logic        [    SF_PLRU_W-1:0] plru_touched_d2;
  logic                            victim_valid_d2;
  sf_way_t                         victim_way_d2;
  logic                            victim_free_d2;
  sf_entry_t                       victim_entry_d2;
  logic                            evc_ahead_d2;
  logic                            evc_park_d2;
  logic                            evict_now_d3;
  logic                            held_ok_d2;
  logic                            slot_ok_d2;
  logic                            rsv_ok_d2;
  logic                            can_evict_d2;
  logic                            rsv_short_d2;
  logic                            evict_d2;
  logic                            done_in_set_d2;
  logic                            degraded_d2;
  logic                            holders_unknown_d2;
  logic                            take_way_d2;
  logic                            proto_err_d2;
  logic                            parked_ahead_d2;
  logic                            no_room_d2;
  logic                            park_d2;
  logic                            took_way_d2;
  sf_way_t                         way_d2;
  logic                            write_d2;
  logic                            frees_way_d2;
  sf_entry_t                       install_entry_d2;
  dir_result_t                     res_d2;

  // D3
  logic                            valid_d3;
  dir_result_t                     res_d3;
  sf_entry_t   [      SF_WAYS-1:0] entry_d3;
  sf_rowmeta_t                     meta_d3;
  logic                            park_d3;
  logic                            write_d3;
  logic                            took_way_d3;
  logic                            busy_way_d3;
  logic                            frees_way_d3;
  logic                            replay_d3;
  logic                            woken_d3;
  logic                            no_room_d3;
  logic                            evict_d3;
  sf_entry_t                       evict_entry_d3;
  line_addr_t                      evict_line_d3;
  logic                            evc_park_d3;
  logic                            rsv_short_d3;
  logic                            done_in_set_d3;
  logic                            ce_d3;
  logic                            ue_d3;
  logic                            proto_err_d3;
  dir_lookup_t                     park_lookup_d3;

  // Busy table and park table
  logic                            cmpl_hit;
  sf_set_t                         cmpl_set;
  logic        [     NUM_WAKE-1:0] wake_valid;
  sf_set_t     [     NUM_WAKE-1:0] wake_set;

  // Init sweep: one row of every bank per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      sweep_row_q <= '0;
    end else if (!init_done_q) begin
      sweep_row_q <= sweep_row_q + 1'b1;
      if (sweep_row_q == '1) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign dir_ing_init_done = init_done_q;

  // ---------------------------------------------------------------------------------------------
  // D0
  // ---------------------------------------------------------------------------------------------

  // Arriving lookups first, a replay in the cycles they leave free or once it is urgent. Nothing
  // enters while the write queue is full.
  assign can_take_d0       = init_done_q && !wq_full && !snp_dir_stall;
  assign dir_trk_req_ready = can_take_d0 && !replay_urgent;
  assign replay_take       = can_take_d0 && replay_valid && (replay_urgent || !trk_dir_req_valid);
  assign req_take_d0       = trk_dir_req_valid && dir_trk_req_ready;
  assign valid_d0          = replay_take || req_take_d0;
  assign lookup_d0         = replay_take ? replay_lookup : trk_dir_req;
  assign set_d0            = sf_set_of(lookup_d0.line_addr);

  // RAM ports: the sweep writes all banks, else the queue drains around the D0 read
  always_comb begin
    ram_wr_bank_en = '0;
    ram_wr_row     = wq_drain_row;
    ram_wr_data    = {{ROW_PAD_W{1'b0}}, wq_drain_code};
    if (!init_done_q) begin
      ram_wr_bank_en = '1;
      ram_wr_row     = sweep_row_q;
      ram_wr_data    = '0;
    end else if (wq_drain_valid) begin
      ram_wr_bank_en[wq_drain_bank] = 1'b1;
    end
  end

  wf_dir_ram u_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_valid  (valid_d0),
      .rd_bank   (set_d0[DIR_BANK_W-1:0]),
      .rd_row    (set_d0[SF_SET_W-1:DIR_BANK_W]),
      .wr_bank_en(ram_wr_bank_en),
      .wr_row    (ram_wr_row),
      .wr_data   (ram_wr_data),
      .rd_data   (ram_rd_data)
  );

  wf_dir_wq #(
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_valid (wq_push),
      .push_set   (res_d3.set),
      .push_code  (wq_push_code),
      .inject_ce  (cfg.inject_ce),
      .inject_ue  (cfg.inject_ue),
      .inject_way ((res_d3.hit || took_way_d3) ? res_d3.way : '0),
      .rd_valid   (valid_d0),
      .rd_bank    (set_d0[DIR_BANK_W-1:0]),
      .drain_valid(wq_drain_valid),
      .drain_bank (wq_drain_bank),
      .drain_row  (wq_drain_row),
      .drain_code (wq_drain_code),
      .look_set   (set_d1),
      .look_hit   (wq_look_hit),
      .look_code  (wq_look_code),
      .full       (wq_full),
      .count      (wq_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d1 <= 1'b0;
    end else begin
      valid_d1 <= valid_d0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_d0) begin
      lookup_d1 <= lookup_d0;
      set_d1    <= set_d0;
      replay_d1 <= replay_take;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // D1
  // ---------------------------------------------------------------------------------------------

  // The write queue copy is taken here, while a row draining in this cycle is still queued,
  // so a drain between this lookup's read and its D2 is never missed and drained rows need no
  // hold. The D3 row of the lookup two ahead is in the queue lookup as its push, and the row
  // of the lookup just ahead is merged in D2.
  wf_dir_merge u_merge (
      .ram_code        (ram_rd_data[SF_ROW_USED_W-1:0]),
      .queued          (wq_look_hit),
      .queued_code     (wq_look_code),
      .entry           (entry_d1),
      .meta            (meta_d1),
      .single_err      (single_err_d1),
      .entry_double_err(entry_double_err_d1),
      .meta_double_err (meta_double_err_d1)
  );

  wf_dir_busy u_busy (
      .clk       (clk),
      .rst_n     (rst_n),
      .take_valid(valid_d3 && busy_way_d3),
      .take_id   (res_d3.trk_id),
      .take_set  (res_d3.set),
      .take_way  (res_d3.way),
      .cmpl_valid(trk_dir_cmpl_valid),
      .cmpl_id   (trk_dir_cmpl_id),
      .cmpl_hit  (cmpl_hit),
      .cmpl_set  (cmpl_set),
      .look_set  (set_d1),
      .look_busy (table_busy_d1)
  );

  // A hit marks its way busy even when it leaves the entry alone (a failed Upgrade or a stale
  // Victim), because the line must not be back-invalidated before the transaction completes
  assign busy_way_d3 = took_way_d3 || (res_d3.hit && !park_d3);

  // Busy ways and parked lookups include what D3 records in this cycle
  assign busy_d1 = table_busy_d1
      | ((valid_d3 && busy_way_d3 && (res_d3.set == set_d1)) ? sf_way_vec_t'(1) << res_d3.way : '0);
  assign parked_d1 = table_parked_d1 || (valid_d3 && park_d3 && (res_d3.set == set_d1));
  assign ahead_same_set_d1 = valid_d2 && (set_d2 == set_d1);
  assign evc_done_d1 = evc_dir_done_valid && (evc_dir_done_set == set_d1);
  assign woken_d1 = (cmpl_hit && (cmpl_set == set_d1)) || evc_done_d1;

  // Evictions in flight, including the one D3 creates now
  assign dir_evc_look_line = lookup_d1.line_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d2 <= 1'b0;
    end else begin
      valid_d2 <= valid_d1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_d1) begin
      lookup_d2           <= lookup_d1;
      set_d2              <= set_d1;
      replay_d2           <= replay_d1;
      entry_d2            <= entry_d1;
      meta_d2             <= meta_d1;
      single_err_d2       <= single_err_d1;
      entry_double_err_d2 <= entry_double_err_d1;
      meta_double_err_d2  <= meta_double_err_d1;
      busy_d2             <= busy_d1;
      parked_d2           <= parked_d1;
      ahead_same_set_d2   <= ahead_same_set_d1;
      woken_d2            <= woken_d1;
      evc_hit_d2          <= evc_dir_look_hit;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // D2
  // ---------------------------------------------------------------------------------------------

  assign tag_d2 = sf_tag_of(lookup_d2.line_addr);

  wf_dir_match u_match (
      .tag                 (tag_d2),
      .ahead_same_set      (ahead_same_set_d2),
      .ahead_write         (write_d3),
      .own_entry           (entry_d2),
      .own_meta            (meta_d2),
      .own_single_err      (single_err_d2),
      .own_entry_double_err(entry_double_err_d2),
      .own_meta_double_err (meta_double_err_d2),
      .ahead_entry         (entry_d3),
      .ahead_meta          (meta_d3),
      .use_ahead           (use_ahead_d2),
      .row_entry           (row_entry_d2),
      .row_meta            (row_meta_d2),
      .way_valid           (way_valid_d2),
      .match               (match_d2),
      .ue_way              (ue_way_d2),
      .ue_meta             (ue_meta_d2),
      .ce                  (ce_d2),
      .ue                  (ue_d2),
      .hit                 (hit_d2),
      .hit_way             (hit_way_d2),
      .hit_entry           (prev_entry_d2)
  );

  // Busy ways include the way the lookup just ahead takes in D3 now
  assign busy_all_d2 = busy_d2
      | ((ahead_same_set_d2 && busy_way_d3) ? sf_way_vec_t'(1) << res_d3.way : '0);

  // A lost row metadata restarts the replacement order
  assign plru_base_d2 = ue_meta_d2 ? '0 : row_meta_d2.plru;

  wf_dir_plru u_plru (
      .plru        (plru_base_d2),
      .valid       (way_valid_d2),
      .busy        (busy_all_d2),
      .victim_valid(victim_valid_d2),
      .victim_way  (victim_way_d2),
      .victim_free (victim_free_d2),
      .touch_way   (way_d2),
      .plru_touched(plru_touched_d2)
  );

  always_comb begin
    victim_entry_d2 = '0;
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      if (victim_way_d2 == sf_way_t'(way)) begin
        victim_entry_d2 = row_entry_d2[way];
      end
    end
  end

  // The eviction D3 creates now is of a line in this set, so a set and tag match names it
  assign evc_ahead_d2 = ahead_same_set_d2 && evict_now_d3 && (evict_entry_d3.tag == tag_d2);
  assign evc_park_d2 = evc_hit_d2 || evc_ahead_d2;

  // An eviction needs a held tracker entry and a slot beyond what D3 takes in this cycle.
  // Both counts are registered, so this stays off the compare path.
  assign evict_now_d3 = valid_d3 && evict_d3;
  assign held_ok_d2 = evict_now_d3 ? (trk_dir_evc_held >= EVC_HELD_CNT_W'(2))
      : (trk_dir_evc_held != '0);
  assign slot_ok_d2 = evict_now_d3 ? (evc_dir_free >= EVC_CNT_W'(2)) : (evc_dir_free != '0);
  assign rsv_ok_d2 = held_ok_d2 && slot_ok_d2;
  assign can_evict_d2 = victim_valid_d2 && rsv_ok_d2;
  assign rsv_short_d2 = victim_valid_d2 && !rsv_ok_d2;

  // An uncorrectable row marks the set degraded. A lookup whose own line hits a good way keeps
  // its holders, while every miss in the set, the one that found the error included, loses them.
  assign degraded_d2 = ue_d2 || row_meta_d2.degraded;
  assign holders_unknown_d2 = degraded_d2 && !hit_d2;

  wf_dir_decide u_decide (
      .req_opcode     (lookup_d2.opcode),
      .req_agent      (lookup_d2.req_agent),
      .prev_state     (prev_entry_d2.state),
      .prev_vec       (prev_entry_d2.vec),
      .holders_unknown(holders_unknown_d2),
      .take_way       (take_way_d2),
      .proto_err      (proto_err_d2),
      .next_state     (res_d2.next_state),
      .next_vec       (res_d2.next_vec),
      .mem_data       (res_d2.mem_data),
      .grant_state    (res_d2.grant_state),
      .ack_cnt        (res_d2.ack_cnt),
      .fwd            (res_d2.fwd),
      .fwd_opcode     (res_d2.fwd_opcode),
      .fwd_tgt        (res_d2.fwd_tgt),
      .inv_vec        (res_d2.inv_vec),
      .invwb_vec      (res_d2.invwb_vec),
      .rsp            (res_d2.rsp),
      .rsp_opcode     (res_d2.rsp_opcode),
      .data_rsp       (res_d2.data_rsp),
      .pull           (res_d2.pull),
      .compack        (res_d2.compack),
      .mem_write      (res_d2.mem_write),
      .unknown        (res_d2.holders_unknown)
  );

  // Park when the line is being evicted, when a miss has no way it may take, or when older
  // lookups of the set are parked. A replay is the oldest of its set, so only the way matters.
  assign parked_ahead_d2 = !replay_d2 && (parked_d2 || (ahead_same_set_d2 && park_d3));
  assign no_room_d2 = !victim_free_d2 && !can_evict_d2;
  assign park_d2 = evc_park_d2 || (take_way_d2 && !hit_d2 && (no_room_d2 || parked_ahead_d2));
  assign took_way_d2 = take_way_d2 && !park_d2;
  assign evict_d2 = took_way_d2 && !hit_d2 && !victim_free_d2;
  assign way_d2 = hit_d2 ? hit_way_d2 : victim_way_d2;

  // New row. A corrected or degraded row is written even by a parking lookup.
  assign install_entry_d2 = '{tag: tag_d2, state: res_d2.next_state, vec: res_d2.next_vec};

  wf_dir_row_write u_row_write (
      .clk          (clk),
      .load         (valid_d2),
      .row_entry    (row_entry_d2),
      .ue_way       (ue_way_d2),
      .install      (took_way_d2),
      .way          (way_d2),
      .install_entry(install_entry_d2),
      .degraded     (degraded_d2),
      .touch        (took_way_d2),
      .plru_base    (plru_base_d2),
      .plru_touched (plru_touched_d2),
      .entry_d3     (entry_d3),
      .meta_d3      (meta_d3),
      .code_d3      (wq_push_code)
  );

  assign write_d2 = !park_d2 || ce_d2 || ue_d2;
  assign frees_way_d2 = (ue_way_d2 != '0) || (took_way_d2 && hit_d2 && (res_d2.next_state == DIR_I));

  assign res_d2.trk_id = lookup_d2.trk_id;
  assign res_d2.opcode = lookup_d2.opcode;
  assign res_d2.req_agent = lookup_d2.req_agent;
  assign res_d2.req_txn = lookup_d2.req_txn;
  assign res_d2.line_addr = lookup_d2.line_addr;
  assign res_d2.hit = hit_d2;
  assign res_d2.set = set_d2;
  assign res_d2.way = way_d2;
  assign res_d2.prev_state = prev_entry_d2.state;
  assign res_d2.prev_vec = prev_entry_d2.vec;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d3 <= 1'b0;
    end else begin
      valid_d3 <= valid_d2;
    end
  end

  assign done_in_set_d2 = evc_dir_done_valid && (evc_dir_done_set == set_d2);

  always_ff @(posedge clk) begin
    if (valid_d2 && evict_d2) begin
      evict_entry_d3 <= victim_entry_d2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_d2) begin
      res_d3       <= res_d2;
      park_d3      <= park_d2;
      write_d3     <= write_d2;
      took_way_d3  <= took_way_d2;
      frees_way_d3 <= frees_way_d2;
      replay_d3    <= replay_d2;
      woken_d3     <= woken_d2 || (cmpl_hit && (cmpl_set == set_d2)) || done_in_set_d2;
      no_room_d3   <= no_room_d2 || evc_park_d2;
      evict_d3     <= evict_d2;
      evc_park_d3  <= evc_park_d2;
      rsv_short_d3 <= rsv_short_d2 && !victim_free_d2 && take_way_d2 && !hit_d2 && !evc_park_d2;
      ce_d3        <= ce_d2;
      ue_d3        <= ue_d2;
      proto_err_d3 <= proto_err_d2;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // D3
  // ---------------------------------------------------------------------------------------------

  assign wq_push = valid_d3 && write_d3;

  assign park_lookup_d3 = '{
          trk_id: res_d3.trk_id,
          opcode: res_d3.opcode,
          req_agent: res_d3.req_agent,
          req_txn: res_d3.req_txn,
          line_addr: res_d3.line_addr
      };

  // Eviction of the victim's old line. The slice bits of a line are the same for every line
  // of the slice, so they come from the lookup.
  assign evict_line_d3 = sf_line_of(evict_entry_d3.tag, res_d3.set, res_d3.line_addr);

  assign dir_trk_evc_valid = evict_now_d3;
  assign dir_trk_evc = '{
          trk_id: trk_dir_evc_id,
          line_addr: evict_line_d3,
          state: evict_entry_d3.state,
          vec: evict_entry_d3.vec
      };

  assign dir_evc_park_valid = valid_d3 && park_d3 && evc_park_d3;
  assign dir_evc_park_line = res_d3.line_addr;

  // Wake-ups: a completion in the set, a D3 write that frees a way of it, an eviction done
  assign wake_valid[0] = cmpl_hit;
  assign wake_set[0] = cmpl_set;
  assign wake_valid[1] = valid_d3 && write_d3 && frees_way_d3;
  assign wake_set[1] = res_d3.set;
  assign wake_valid[2] = evc_dir_done_valid;
  assign wake_set[2] = evc_dir_done_set;
  assign done_in_set_d3 = evc_dir_done_valid && (evc_dir_done_set == res_d3.set);

  wf_dir_park #(
      .NUM_WAKE(NUM_WAKE)
  ) u_park (
      .clk          (clk),
      .rst_n        (rst_n),
      .park_valid   (valid_d3 && park_d3),
      .park_lookup  (park_lookup_d3),
      .park_set     (res_d3.set),
      .park_replay  (replay_d3),
      .park_woken   (woken_d3 || (cmpl_hit && (cmpl_set == res_d3.set)) || done_in_set_d3),
      .park_no_room (no_room_d3),
      .park_rsv     (rsv_short_d3),
      .rsv_avail    ((trk_dir_evc_held != '0) && (evc_dir_free != '0)),
      .done_valid   (valid_d3 && !park_d3 && replay_d3),
      .done_id      (res_d3.trk_id),
      .wake_valid   (wake_valid),
      .wake_set     (wake_set),
      .look_set     (set_d1),
      .look_parked  (table_parked_d1),
      .replay_valid (replay_valid),
      .replay_lookup(replay_lookup),
      .replay_urgent(replay_urgent),
      .replay_take  (replay_take),
      .inject_park  (cfg.inject_park),
      .reissue_valid(dir_trk_reissue_valid),
      .reissue_id   (dir_trk_reissue_id),
      .ras_err      (dir_park_ras_err)
  );

  // Result, errors and events
  assign dir_res_valid = valid_d3 && !park_d3;
  assign dir_res = res_d3;

  always_comb begin
    dir_ras_err                 = '0;
    dir_ras_err.hit[ERR_DIR_CE] = valid_d3 && ce_d3;
    dir_ras_err.hit[ERR_DIR_UE] = valid_d3 && ue_d3;
    dir_ras_err.hit[ERR_PROTO]  = valid_d3 && !park_d3 && proto_err_d3;
    dir_ras_err.line_addr       = res_d3.line_addr;
    dir_ras_err.agent           = res_d3.req_agent;
  end

  always_comb begin
    dir_perf                = '0;
    dir_perf[PERF_DIR_HIT]  = valid_d3 && !park_d3 && res_d3.hit;
    dir_perf[PERF_DIR_MISS] = valid_d3 && !park_d3 && !res_d3.hit;
    dir_perf[PERF_DIR_PARK] = valid_d3 && park_d3;
    dir_perf[PERF_DIR_PASS] = valid_d0;
  end

  // ---------------------------------------------------------------------------------------------
  // Variant
  // ---------------------------------------------------------------------------------------------

  // MD keeps its state in memory metadata behind a 512 x 8 directory cache. That cache, the
  // metadata pass and the writeback queue are not built yet, so the SF array stands in and
  // the metadata returned with reads is ignored.
`ifndef SYNTHESIS
  if (VARIANT == VAR_MD) begin : g_md_not_built
    $info("wf_dir_pipe: MD directory cache not built, the SF array stands in");
  end
`endif

  // Row padding and the hit entry's tag are not read, and the queue count and victim flag are
  // for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  assign unused_bits = ^{mem_dir_meta_valid, mem_dir_meta, cfg.md_enable, cfg.inject_meta,
      cfg.inject_io_be, cfg.inject_wq_be, cfg.inject_commit, cfg.inject_dmeta,
      cfg.inject_wait, cfg.irq_enable, ram_rd_data[SF_ROW_W-1:SF_ROW_USED_W], prev_entry_d2.tag,
      wq_count, victim_valid_d2};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
