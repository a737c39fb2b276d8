// MD directory pipeline: the SF four-stage structure over a 512 x 8 directory cache whose
// misses take their state from memory metadata. A fresh read with its line read in flight
// installs at its first pass what state I would give and sends a provisional result, which the
// metadata then confirms or replaces by a replay. Any other miss with no state yet emits no
// result and waits, keeping its read, until that read's metadata is in, then replays and
// installs its entry. A dirty victim goes to the writeback queue, whose entries also supply
// state to lookups until their B. Write queue bypass, busy ways and parking work as in SF.
module wf_dir_pipe_md
  import wf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        trk_dir_req_valid,
    input  dir_lookup_t trk_dir_req,
    output logic        dir_trk_req_ready,
    input  logic        trk_dir_cmpl_valid,
    input  trk_id_t     trk_dir_cmpl_id,
    input  logic        snp_dir_stall,

    // Parked or waiting lookup whose row failed its check, to be issued again
    output logic    dir_trk_reissue_valid,
    output trk_id_t dir_trk_reissue_id,

    output logic        dir_res_valid,
    output dir_result_t dir_res,
    output logic        dir_res_prov,
    output logic        dir_confirm_valid,
    output trk_id_t     dir_confirm_id,
    output logic        dir_ing_init_done,

    input logic      mem_dir_meta_valid,
    input mem_meta_t mem_dir_meta,

    // Tracker reads as the memory interface takes them
    input logic        trk_mem_rd_valid,
    input mem_rd_req_t trk_mem_rd,
    input logic        mem_trk_rd_ready,
    input logic        mem_trk_rd_done_valid,
    input trk_id_t     mem_trk_rd_done_id,

    output logic        dir_mem_rd_valid,
    output mem_rd_req_t dir_mem_rd,
    input  logic        mem_dir_rd_ready,

    // Line read of a waiting head that has none, issued by the tracker if it takes it
    output logic    dir_trk_rd_valid,
    output trk_id_t dir_trk_rd_id,
    input  logic    trk_dir_rd_taken,

    // Tracker entries whose line a writeback kills in this cycle
    input trk_vec_t trk_dir_kill_hit,

    output logic        wb_mem_wr_valid,
    output mem_wr_req_t wb_mem_wr,
    output md_wb_idx_t  wb_mem_wr_idx,
    input  logic        mem_wb_wr_ready,
    input  logic        mem_wb_done_valid,
    input  md_wb_done_t mem_wb_done,
    input  logic        mem_wb_merged_valid,
    input  md_wb_idx_t  mem_wb_merged_idx,
    input  logic        mem_wb_lost_valid,
    input  line_addr_t  mem_wb_lost_line,
    output logic        wb_trk_kill_valid,
    output line_addr_t  wb_trk_kill_line,

    input  cfg_t      cfg,
    output err_evt_t  dir_ras_err,
    output err_evt_t  dir_park_ras_err,
    output err_evt_t  dir_wb_ras_err,
    output err_evt_t  dir_overflow_ras_err,
    output err_evt_t  dir_meta_ras_err,
    output err_evt_t  dir_wait_ras_err,
    output perf_vec_t dir_perf
);

  localparam int unsigned WQ_DEPTH = 4;
  localparam int unsigned WQ_CNT_W = $clog2(WQ_DEPTH + 1);
  localparam int unsigned NUM_WAKE = 2;
  localparam int unsigned ROW_PAD_W = MD_ROW_W - MD_ROW_USED_W;
  localparam int unsigned WQ_PAD_W = SF_ROW_USED_W - MD_ROW_USED_W;
  localparam int unsigned PLRU_W = MD_WAYS - 1;

  // Init sweep
  logic                            init_done_q;
  logic        [MD_ROW_ADDR_W-1:0] sweep_row_q;

  // D0
  logic                            can_take;
  logic                            meta_replay_valid;
  dir_lookup_t                     meta_replay_lookup;
  logic                            meta_replay_take;
  logic                            meta_replay_fail_d1;
  logic                            replay_valid;
  dir_lookup_t                     replay_lookup;
  logic                            replay_urgent;
  logic                            replay_take;
  logic                            req_take_d0;
  logic                            valid_d0;
  dir_lookup_t                     lookup_d0;
  md_set_t                         set_d0;

  // RAM and write queue
  logic        [    DIR_BANKS-1:0] ram_wr_bank_en;
  logic        [MD_ROW_ADDR_W-1:0] ram_wr_row;
  logic        [     MD_ROW_W-1:0] ram_wr_data;
  logic        [     MD_ROW_W-1:0] ram_rd_data;
  logic                            wq_push;
  logic        [MD_ROW_USED_W-1:0] row_code_d3;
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
  md_set_t                         set_d1;
  logic                            replay_d1;
  sf_way_vec_t                     table_busy_d1;
  logic                            table_parked_d1;
  md_entry_t   [      MD_WAYS-1:0] entry_d1;
  sf_rowmeta_t                     meta_d1;
  logic                            single_err_d1;
  md_way_vec_t                     entry_double_err_d1;
  logic                            meta_double_err_d1;
  md_way_vec_t                     busy_d1;
  logic                            parked_d1;
  logic                            ahead_same_set_d1;
  logic                            woken_d1;
  logic                            wb_table_hit_d1;
  md_wb_idx_t                      wb_table_idx_d1;
  md_meta_t                        wb_table_meta_d1;
  logic                            wb_push_same_d1;
  logic                            wb_hit_d1;
  md_wb_idx_t                      wb_idx_d1;
  md_meta_t                        wb_meta_d1;
  logic                            unknown_d1;
  logic                            have_meta_d1;
  md_meta_t                        mem_meta_d1;
  logic                            mem_meta_ce_d1;
  logic                            mem_meta_bad_d1;
  logic                            mem_meta_row_err_d1;
  logic                            rd_open_d1;
  logic                            own_prov_d1;
  logic                            prov_kind_d1;

  // D2
  logic                            valid_d2;
  dir_lookup_t                     lookup_d2;
  md_set_t                         set_d2;
  logic                            replay_d2;
  md_entry_t   [      MD_WAYS-1:0] entry_d2;
  sf_rowmeta_t                     meta_d2;
  logic                            single_err_d2;
  md_way_vec_t                     entry_double_err_d2;
  logic                            meta_double_err_d2;
  md_way_vec_t                     busy_d2;
  logic                            parked_d2;
  logic                            ahead_same_set_d2;
  logic                            woken_d2;
  logic                            wb_table_hit_d2;
  md_wb_idx_t                      wb_table_idx_d2;
  md_meta_t                        wb_table_meta_d2;
  logic                            unknown_d2;
  logic                            have_meta_d2;
  md_meta_t                        mem_meta_d2;
  logic                            mem_meta_ce_d2;
  logic                            mem_meta_bad_d2;
  logic                            mem_meta_row_err_d2;
  logic                            prov_ok_d2;
  logic                            own_prov_d2;

  md_tag_t                         tag_d2;
  md_entry_t   [      MD_WAYS-1:0] row_entry_d2;
  sf_rowmeta_t                     row_meta_d2;
  md_way_vec_t                     way_valid_d2;
  md_way_vec_t                     ue_way_d2;
  logic                            ue_meta_d2;
  logic                            ce_d2;
  logic                            ue_d2;
  logic                            hit_d2;
  logic                            state_hit_d2;
  md_way_t                         hit_way_d2;
  md_entry_t                       hit_entry_d2;
  logic                            wb_push_same_d2;
  logic                            wb_hit_d2;
  md_wb_idx_t                      wb_idx_d2;
  md_meta_t                        wb_meta_d2;
  logic                            from_memory_d2;
  md_meta_t                        prev_d2;
  md_way_vec_t                     busy_all_d2;
  logic        [       PLRU_W-1:0] plru_base_d2;
  logic        [       PLRU_W-1:0] plru_touched_d2;
  logic                            victim_valid_d2;
  md_way_t                         victim_way_d2;
  logic                            victim_free_d2;
  logic                            degraded_d2;
  logic                            holders_unknown_d2;
  logic                            wait_d2;
  logic                            prov_d2;
  logic                            take_way_d2;
  logic                            proto_err_d2;
  logic                            parked_ahead_d2;
  logic                            no_room_d2;
  logic                            park_d2;
  logic                            took_way_d2;
  md_way_t                         way_d2;
  logic                            changed_d2;
  logic                            dirty_d2;
  md_entry_t                       victim_entry_d2;
  logic                            evict_d2;
  logic                            drop_d2;
  logic                            install_d2;
  logic                            own_wb_d2;
  logic                            unknown_wb_d2;
  logic                            record_d2;
  logic                            wb_push_d2;
  logic                            take_wb_d2;
  logic                            write_d2;
  logic                            frees_way_d2;
  logic                            meta_err_d2;
  logic                            meta_row_err_d2;
  md_entry_t                       install_entry_d2;
  dir_result_t                     res_d2;

  // D3
  logic                            valid_d3;
  dir_result_t                     res_d3;
  md_set_t                         set_d3;
  md_way_t                         way_d3;
  md_entry_t   [      MD_WAYS-1:0] entry_d3;
  sf_rowmeta_t                     meta_d3;
  logic                            park_d3;
  logic                            wait_d3;
  logic                            prov_d3;
  logic                            own_prov_d3;
  logic                            write_d3;
  logic                            took_way_d3;
  logic                            busy_way_d3;
  logic                            frees_way_d3;
  logic                            replay_d3;
  logic                            woken_d3;
  logic                            no_room_d3;
  logic                            ce_d3;
  logic                            ue_d3;
  logic                            meta_err_d3;
  logic                            meta_row_err_d3;
  logic                            proto_err_d3;
  logic                            evict_d3;
  logic                            victim_wb_d3;
  line_addr_t                      evict_line_d3;
  md_meta_t                        evict_meta_d3;
  logic                            take_wb_d3;
  md_wb_idx_t                      take_idx_d3;
  dir_lookup_t                     lookup_d3;
  logic                            commit_d3;
  logic                            meta_commit_d3;
  logic                            record_d3;

  // Busy table, park table and writeback queue
  logic                            cmpl_hit;
  sf_set_t                         cmpl_set;
  logic        [     NUM_WAKE-1:0] wake_valid;
  sf_set_t     [     NUM_WAKE-1:0] wake_set;
  logic                            wb_room;
  logic                            wb_err_valid;
  line_addr_t                      wb_err_line;
  logic                            wb_overflow;
  logic                            wb_overflow_q;
  line_addr_t                      wb_err_line_q;
  logic                            park_reissue_valid;
  trk_id_t                         park_reissue_id;
  logic                            meta_reissue_valid;
  trk_id_t                         meta_reissue_id;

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

  // Metadata replays first, then the tracker, and a parked replay in the cycles they leave free
  // or ahead of both once it is urgent. A lookup is taken only while the writeback queue can
  // hold a victim from every lookup in flight.
  assign can_take          = init_done_q && !wq_full && !snp_dir_stall && wb_room;
  assign meta_replay_take  = can_take && meta_replay_valid && !replay_urgent;
  assign replay_take       = can_take && replay_valid
      && (replay_urgent || (!meta_replay_valid && !trk_dir_req_valid));
  assign dir_trk_req_ready = can_take && !meta_replay_valid && !replay_urgent;
  assign req_take_d0       = trk_dir_req_valid && dir_trk_req_ready;
  assign valid_d0          = meta_replay_take || replay_take || req_take_d0;

  always_comb begin
    if (replay_take) begin
      lookup_d0 = replay_lookup;
    end else if (meta_replay_valid) begin
      lookup_d0 = meta_replay_lookup;
    end else begin
      lookup_d0 = trk_dir_req;
    end
  end

  assign set_d0 = md_set_of(lookup_d0.line_addr);

  // RAM ports: the sweep writes all banks, else the queue drains around the D0 read
  always_comb begin
    ram_wr_bank_en = '0;
    ram_wr_row     = wq_drain_row[MD_ROW_ADDR_W-1:0];
    ram_wr_data    = {{ROW_PAD_W{1'b0}}, wq_drain_code[MD_ROW_USED_W-1:0]};
    if (!init_done_q) begin
      ram_wr_bank_en = '1;
      ram_wr_row     = sweep_row_q;
      ram_wr_data    = '0;
    end else if (wq_drain_valid) begin
      ram_wr_bank_en[wq_drain_bank] = 1'b1;
    end
  end

  wf_dir_ram #(
      .ROWS (MD_ROWS),
      .ROW_W(MD_ROW_W)
  ) u_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_valid  (valid_d0),
      .rd_bank   (set_d0[DIR_BANK_W-1:0]),
      .rd_row    (set_d0[MD_SET_W-1:DIR_BANK_W]),
      .wr_bank_en(ram_wr_bank_en),
      .wr_row    (ram_wr_row),
      .wr_data   (ram_wr_data),
      .rd_data   (ram_rd_data)
  );

  // The SF write queue carries MD rows in the low bits of its row and set fields
  wf_dir_wq #(
      .DEPTH  (WQ_DEPTH),
      .ENTRY_W(MD_ENTRY_W),
      .WAYS   (MD_WAYS)
  ) u_wq (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_valid (wq_push),
      .push_set   (sf_set_t'(set_d3)),
      .push_code  ({{WQ_PAD_W{1'b0}}, row_code_d3}),
      .inject_ce  (cfg.inject_ce),
      .inject_ue  (cfg.inject_ue),
      .inject_way ((res_d3.hit || took_way_d3) ? sf_way_t'(way_d3) : '0),
      .rd_valid   (valid_d0),
      .rd_bank    (set_d0[DIR_BANK_W-1:0]),
      .drain_valid(wq_drain_valid),
      .drain_bank (wq_drain_bank),
      .drain_row  (wq_drain_row),
      .drain_code (wq_drain_code),
      .look_set   (sf_set_t'(set_d1)),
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

  // As in SF, the queue copy is taken while a row draining in this cycle is still queued
  wf_dir_merge #(
      .entry_t  (md_entry_t),
      .WAYS     (MD_WAYS),
      .WAY_ECC_W(MD_ENTRY_ECC_W)
  ) u_merge (
      .ram_code        (ram_rd_data[MD_ROW_USED_W-1:0]),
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
      .take_set  (sf_set_t'(set_d3)),
      .take_way  (sf_way_t'(way_d3)),
      .cmpl_valid(trk_dir_cmpl_valid),
      .cmpl_id   (trk_dir_cmpl_id),
      .cmpl_hit  (cmpl_hit),
      .cmpl_set  (cmpl_set),
      .look_set  (sf_set_t'(set_d1)),
      .look_busy (table_busy_d1)
  );

  assign busy_d1 = table_busy_d1[MD_WAYS-1:0]
      | ((valid_d3 && busy_way_d3 && (set_d3 == set_d1)) ? md_way_vec_t'(1) << way_d3 : '0);
  assign parked_d1 = table_parked_d1 || (valid_d3 && park_d3 && (set_d3 == set_d1));
  assign ahead_same_set_d1 = valid_d2 && (set_d2 == set_d1);
  assign woken_d1 = cmpl_hit && (cmpl_set == sf_set_t'(set_d1));

  // Writeback queue, including the victim D3 pushes in this cycle
  assign wb_push_same_d1 = valid_d3 && evict_d3 && (evict_line_d3 == lookup_d1.line_addr);
  assign wb_hit_d1 = wb_table_hit_d1 || wb_push_same_d1;
  assign wb_idx_d1 = wb_push_same_d1 ? wb_mem_wr_idx : wb_table_idx_d1;
  assign wb_meta_d1 = wb_push_same_d1 ? evict_meta_d3 : wb_table_meta_d1;

  // Candidates for a provisional install: a fresh read by a caching agent, or an I/O read
  assign prov_kind_d1 = (((lookup_d1.opcode == REQ_READ_SHARED)
      || (lookup_d1.opcode == REQ_READ_UNIQUE))
      && (lookup_d1.req_agent < AGENT_W'(NUM_CACHE_AGENTS)))
      || (lookup_d1.opcode == REQ_IO_READ);

  // A metadata replay whose request row failed its check ends here
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d2 <= 1'b0;
    end else begin
      valid_d2 <= valid_d1 && !meta_replay_fail_d1;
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
      wb_table_hit_d2     <= wb_hit_d1;
      wb_table_idx_d2     <= wb_idx_d1;
      wb_table_meta_d2    <= wb_meta_d1;
      unknown_d2          <= unknown_d1;
      have_meta_d2        <= have_meta_d1;
      prov_ok_d2          <= prov_kind_d1 && rd_open_d1 && !own_prov_d1;
      own_prov_d2         <= own_prov_d1;
      mem_meta_ce_d2      <= mem_meta_ce_d1;
      mem_meta_bad_d2     <= mem_meta_bad_d1;
      mem_meta_row_err_d2 <= mem_meta_row_err_d1;
    end
  end

  // With no metadata yet the state from memory reads as I, which is what a provisional install
  // decides with. The mux sits ahead of the D2 flop to keep it out of the D2 select.
  always_ff @(posedge clk) begin
    if (valid_d1) begin
      mem_meta_d2 <= have_meta_d1 ? mem_meta_d1 : '{state: DIR_I, vec: '0};
    end
  end

  // ---------------------------------------------------------------------------------------------
  // D2
  // ---------------------------------------------------------------------------------------------

  assign tag_d2 = md_tag_of(lookup_d2.line_addr);

  // The row source and way matches are for the SF checker
  /* verilator lint_off PINCONNECTEMPTY */
  wf_dir_match #(
      .entry_t(md_entry_t),
      .tag_t  (md_tag_t),
      .WAYS   (MD_WAYS),
      .WAY_W  (MD_WAY_W)
  ) u_match (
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
      .use_ahead           (),
      .row_entry           (row_entry_d2),
      .row_meta            (row_meta_d2),
      .way_valid           (way_valid_d2),
      .match               (),
      .ue_way              (ue_way_d2),
      .ue_meta             (ue_meta_d2),
      .ce                  (ce_d2),
      .ue                  (ue_d2),
      .hit                 (hit_d2),
      .hit_way             (hit_way_d2),
      .hit_entry           (hit_entry_d2)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The lookup just ahead may be evicting this very line now
  assign wb_push_same_d2 = valid_d3 && evict_d3 && (evict_line_d3 == lookup_d2.line_addr);
  // A lookup never takes its state from its own provisional entry
  assign state_hit_d2 = hit_d2 && !own_prov_d2;
  assign wb_hit_d2 = !state_hit_d2 && (wb_table_hit_d2 || wb_push_same_d2);
  assign wb_idx_d2 = wb_push_same_d2 ? wb_mem_wr_idx : wb_table_idx_d2;
  assign wb_meta_d2 = wb_push_same_d2 ? evict_meta_d3 : wb_table_meta_d2;

  // Source of the previous state: cache, writeback queue or memory. As in SF, a lookup whose own
  // line hits a good way of a degraded set is served as usual, and every miss of the set,
  // including one that finds its line in the writeback queue, broadcasts.
  assign degraded_d2 = ue_d2 || row_meta_d2.degraded;
  assign from_memory_d2 = !state_hit_d2 && !wb_hit_d2;
  assign holders_unknown_d2 = (degraded_d2 && !state_hit_d2) || (from_memory_d2 && (unknown_d2
      || (have_meta_d2 && mem_meta_bad_d2)));
  assign wait_d2 = from_memory_d2 && !holders_unknown_d2 && !have_meta_d2;
  assign meta_err_d2 = from_memory_d2 && have_meta_d2 && mem_meta_bad_d2 && !mem_meta_row_err_d2;
  assign meta_row_err_d2 = from_memory_d2 && have_meta_d2 && mem_meta_row_err_d2;

  always_comb begin
    if (state_hit_d2) begin
      prev_d2 = '{state: hit_entry_d2.state, vec: hit_entry_d2.vec};
    end else if (wb_hit_d2) begin
      prev_d2 = wb_meta_d2;
    end else begin
      prev_d2 = mem_meta_d2;
    end
  end

  // Busy ways include the way the lookup just ahead takes in D3 now
  assign busy_all_d2 = busy_d2
      | ((ahead_same_set_d2 && busy_way_d3) ? md_way_vec_t'(1) << way_d3 : '0);

  // The row keeps the SF-sized tree field, of which the 8-way tree uses the low bits
  assign plru_base_d2 = ue_meta_d2 ? '0 : row_meta_d2.plru[PLRU_W-1:0];

  wf_dir_plru #(
      .WAYS(MD_WAYS)
  ) u_plru (
      .plru        (plru_base_d2),
      .valid       (way_valid_d2),
      .busy        (busy_all_d2),
      .victim_valid(victim_valid_d2),
      .victim_way  (victim_way_d2),
      .victim_free (victim_free_d2),
      .touch_way   (way_d2),
      .plru_touched(plru_touched_d2)
  );

  wf_dir_decide u_decide (
      .req_opcode     (lookup_d2.opcode),
      .req_agent      (lookup_d2.req_agent),
      .prev_state     (prev_d2.state),
      .prev_vec       (prev_d2.vec),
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

  // A miss that installs parks when every way is busy, or behind older parked lookups of the
  // set. A lookup still waiting for its metadata never parks. It installs provisionally when it
  // can, and otherwise waits without writing.
  assign parked_ahead_d2 = !replay_d2 && (parked_d2 || (ahead_same_set_d2 && park_d3));
  assign no_room_d2 = !victim_valid_d2;
  assign park_d2 = take_way_d2 && !hit_d2 && !wait_d2 && (no_room_d2 || parked_ahead_d2);
  assign prov_d2 = wait_d2 && prov_ok_d2 && !(take_way_d2 && (no_room_d2 || parked_ahead_d2));
  assign took_way_d2 = take_way_d2 && (!wait_d2 || prov_d2) && !park_d2;
  assign way_d2 = hit_d2 ? hit_way_d2 : victim_way_d2;

  // Victim: a valid way that the state being replaced left dirty goes to the writeback queue
  always_comb begin
    victim_entry_d2 = '0;
    for (int unsigned way = 0; way < MD_WAYS; way++) begin
      if (victim_way_d2 == md_way_t'(way)) begin
        victim_entry_d2 = row_entry_d2[way];
      end
    end
  end

  // A line that leaves every cache leaves the directory cache too, and memory learns of it
  // through the writeback queue unless it already holds I. A transaction that writes the line
  // itself (a dirty Victim, an atomic, an I/O write) sends I on that write's AWUSER instead.
  // A metadata-only write of its own would reach AW long before the data and make the data
  // write wait for its B, holding a write-queue entry about 100 cycles.
  assign drop_d2 = took_way_d2 && (res_d2.next_state == DIR_I);
  assign install_d2 = took_way_d2 && !(drop_d2 && !hit_d2);
  assign own_wb_d2 = (drop_d2 && (prev_d2.state != DIR_I) && !res_d2.mem_write) || unknown_wb_d2;
  assign evict_d2 = install_d2 && !hit_d2 && way_valid_d2[victim_way_d2] && victim_entry_d2.dirty;
  assign wb_push_d2 = evict_d2 || own_wb_d2;
  assign take_wb_d2 = took_way_d2 && wb_hit_d2;

  // A broadcast that leaves its line in I without a data write sends I to memory even when it
  // takes no way (an IO_READ, a stale Victim, a losing Upgrade) and found I, because memory can
  // still hold the holders it has just invalidated. A degraded set is left out, as all its misses
  // broadcast until reset.
  assign unknown_wb_d2 = res_d2.holders_unknown && !degraded_d2 && !park_d2
      && (res_d2.next_state == DIR_I) && !res_d2.mem_write;

  // A commit clears its line from the holders-unknown table only when it leaves the line's state
  // where later lookups find it. A lookup that took a failing writeback's state just before its
  // B can otherwise commit after the line entered the table and take it out again.
  assign record_d2 = state_hit_d2 || (install_d2 && !drop_d2) || own_wb_d2 || res_d2.mem_write
      || (res_d2.holders_unknown && degraded_d2);

  // An entry is dirty when its state may differ from memory
  assign changed_d2 = (res_d2.next_state != prev_d2.state) || (res_d2.next_vec != prev_d2.vec);
  assign dirty_d2 = changed_d2 || wb_hit_d2 || holders_unknown_d2
      || (state_hit_d2 && hit_entry_d2.dirty);

  // New row. A corrected or degraded row is written even by a waiting lookup.
  assign install_entry_d2 = '{
          tag: tag_d2,
          state: res_d2.next_state,
          vec: res_d2.next_vec,
          dirty: dirty_d2
      };

  wf_dir_row_write #(
      .entry_t  (md_entry_t),
      .WAYS     (MD_WAYS),
      .WAY_W    (MD_WAY_W),
      .WAY_ECC_W(MD_ENTRY_ECC_W)
  ) u_row_write (
      .clk          (clk),
      .load         (valid_d2),
      .row_entry    (row_entry_d2),
      .ue_way       (ue_way_d2),
      .install      (install_d2),
      .way          (way_d2),
      .install_entry(install_entry_d2),
      .degraded     (degraded_d2),
      .touch        (took_way_d2),
      .plru_base    (SF_PLRU_W'(plru_base_d2)),
      .plru_touched (SF_PLRU_W'(plru_touched_d2)),
      .entry_d3     (entry_d3),
      .meta_d3      (meta_d3),
      .code_d3      (row_code_d3)
  );

  assign write_d2 = took_way_d2 || ce_d2 || ue_d2;
  assign frees_way_d2 = (ue_way_d2 != '0) || (took_way_d2 && hit_d2 && (res_d2.next_state == DIR_I));

  assign res_d2.trk_id = lookup_d2.trk_id;
  assign res_d2.opcode = lookup_d2.opcode;
  assign res_d2.req_agent = lookup_d2.req_agent;
  assign res_d2.req_txn = lookup_d2.req_txn;
  assign res_d2.line_addr = lookup_d2.line_addr;
  assign res_d2.hit = state_hit_d2;
  assign res_d2.set = sf_set_t'(set_d2);
  assign res_d2.way = sf_way_t'(way_d2);
  assign res_d2.prev_state = prev_d2.state;
  assign res_d2.prev_vec = prev_d2.vec;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d3 <= 1'b0;
    end else begin
      valid_d3 <= valid_d2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_d2) begin
      res_d3 <= res_d2;
      set_d3 <= set_d2;
      way_d3 <= way_d2;
      lookup_d3 <= lookup_d2;
      park_d3 <= park_d2;
      wait_d3 <= wait_d2 && !prov_d2;
      prov_d3 <= prov_d2;
      own_prov_d3 <= own_prov_d2;
      write_d3 <= write_d2;
      took_way_d3 <= took_way_d2;
      frees_way_d3 <= frees_way_d2;
      replay_d3 <= replay_d2;
      woken_d3 <= woken_d2 || (cmpl_hit && (cmpl_set == sf_set_t'(set_d2)));
      no_room_d3 <= no_room_d2;
      ce_d3 <= ce_d2 || (from_memory_d2 && have_meta_d2 && mem_meta_ce_d2);
      ue_d3 <= ue_d2;
      meta_err_d3 <= meta_err_d2;
      meta_row_err_d3 <= meta_row_err_d2;
      proto_err_d3 <= proto_err_d2;
      evict_d3 <= wb_push_d2;
      victim_wb_d3 <= evict_d2;
      evict_line_d3 <= own_wb_d2 ? lookup_d2.line_addr : md_line_of(
          victim_entry_d2.tag, set_d2, lookup_d2.line_addr
      );
      evict_meta_d3 <= own_wb_d2 ?
      '{state: DIR_I, vec: '0}
      :
      '{state: victim_entry_d2.state, vec: victim_entry_d2.vec};
      take_wb_d3 <= take_wb_d2;
      take_idx_d3 <= wb_idx_d2;
      record_d3 <= record_d2;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // D3
  // ---------------------------------------------------------------------------------------------

  // A hit holds its way busy even when its decision leaves the entry alone (a failed Upgrade, a
  // stale Victim), so the line is not written back while its transaction is in progress
  assign busy_way_d3 = took_way_d3 || (res_d3.hit && !park_d3);

  assign wq_push = valid_d3 && write_d3;
  assign commit_d3 = valid_d3 && !park_d3 && !wait_d3;
  assign meta_commit_d3 = commit_d3 && !prov_d3;

  // Wake-ups: a completion in the set, or a D3 write that frees a way of it
  assign wake_valid[0] = cmpl_hit;
  assign wake_set[0] = cmpl_set;
  assign wake_valid[1] = valid_d3 && write_d3 && frees_way_d3;
  assign wake_set[1] = sf_set_t'(set_d3);

  wf_dir_park #(
      .NUM_WAKE(NUM_WAKE)
  ) u_park (
      .clk          (clk),
      .rst_n        (rst_n),
      .park_valid   (valid_d3 && park_d3),
      .park_lookup  (lookup_d3),
      .park_set     (sf_set_t'(set_d3)),
      .park_replay  (replay_d3),
      .park_woken   (woken_d3 || (cmpl_hit && (cmpl_set == sf_set_t'(set_d3)))),
      .park_no_room (no_room_d3),
      .park_rsv     (1'b0),
      .rsv_avail    (1'b0),
      .done_valid   (valid_d3 && !park_d3 && replay_d3),
      .done_id      (res_d3.trk_id),
      .wake_valid   (wake_valid),
      .wake_set     (wake_set),
      .look_set     (sf_set_t'(set_d1)),
      .look_parked  (table_parked_d1),
      .replay_valid (replay_valid),
      .replay_lookup(replay_lookup),
      .replay_urgent(replay_urgent),
      .replay_take  (replay_take),
      .inject_park  (cfg.inject_park),
      .reissue_valid(park_reissue_valid),
      .reissue_id   (park_reissue_id),
      .ras_err      (dir_park_ras_err)
  );

  wf_dcache_meta u_meta (
      .clk              (clk),
      .rst_n            (rst_n),
      .trk_rd_fire      (trk_mem_rd_valid && mem_trk_rd_ready && trk_mem_rd.spec),
      .trk_rd_id        (trk_mem_rd.trk_id),
      .trk_rd_done_valid(mem_trk_rd_done_valid),
      .trk_rd_done_id   (mem_trk_rd_done_id),
      .mem_meta_valid   (mem_dir_meta_valid),
      .mem_meta         (mem_dir_meta),
      .inject_ue        (cfg.inject_meta),
      .inject_state     (cfg.inject_dmeta),
      .inject_wait      (cfg.inject_wait),
      .commit_valid     (meta_commit_d3),
      .commit_id        (res_d3.trk_id),
      .cmpl_valid       (trk_dir_cmpl_valid),
      .cmpl_id          (trk_dir_cmpl_id),
      .kill             (trk_dir_kill_hit),
      .look_rd_valid    (valid_d0),
      .look_rd_id       (lookup_d0.trk_id),
      .look_id          (lookup_d1.trk_id),
      .look_valid       (have_meta_d1),
      .look_meta        (mem_meta_d1),
      .look_ce          (mem_meta_ce_d1),
      .look_bad         (mem_meta_bad_d1),
      .look_row_err     (mem_meta_row_err_d1),
      .look_rd_open     (rd_open_d1),
      .look_own_prov    (own_prov_d1),
      .wait_valid       (valid_d3 && (wait_d3 || prov_d3)),
      .wait_prov        (prov_d3),
      .wait_lookup      (lookup_d3),
      .confirm_valid    (dir_confirm_valid),
      .confirm_id       (dir_confirm_id),
      .dir_trk_rd_valid (dir_trk_rd_valid),
      .dir_trk_rd_id    (dir_trk_rd_id),
      .trk_dir_rd_taken (trk_dir_rd_taken),
      .replay_valid     (meta_replay_valid),
      .replay_lookup    (meta_replay_lookup),
      .replay_take      (meta_replay_take),
      .replay_fail      (meta_replay_fail_d1),
      .dir_mem_rd_valid (dir_mem_rd_valid),
      .dir_mem_rd       (dir_mem_rd),
      .mem_dir_rd_ready (mem_dir_rd_ready),
      .reissue_busy     (park_reissue_valid),
      .reissue_valid    (meta_reissue_valid),
      .reissue_id       (meta_reissue_id),
      .ras_err          (dir_wait_ras_err)
  );

  // Lookups issued again: the metadata table holds its own back while the park table drops one
  assign dir_trk_reissue_valid = park_reissue_valid || meta_reissue_valid;
  assign dir_trk_reissue_id    = park_reissue_valid ? park_reissue_id : meta_reissue_id;

  wf_dcache_wb u_wb (
      .clk                (clk),
      .rst_n              (rst_n),
      .push_valid         (valid_d3 && evict_d3),
      .push_line          (evict_line_d3),
      .push_meta          (evict_meta_d3),
      .room               (wb_room),
      .look_line          (lookup_d1.line_addr),
      .look_hit           (wb_table_hit_d1),
      .look_idx           (wb_table_idx_d1),
      .look_meta          (wb_table_meta_d1),
      .look_unknown       (unknown_d1),
      .take_valid         (valid_d3 && take_wb_d3),
      .take_idx           (take_idx_d3),
      .clear_valid        (commit_d3 && record_d3),
      .clear_line         (res_d3.line_addr),
      .wb_mem_wr_valid    (wb_mem_wr_valid),
      .wb_mem_wr          (wb_mem_wr),
      .wb_mem_wr_idx      (wb_mem_wr_idx),
      .mem_wb_wr_ready    (mem_wb_wr_ready),
      .wb_trk_kill_valid  (wb_trk_kill_valid),
      .wb_trk_kill_line   (wb_trk_kill_line),
      .mem_wb_done_valid  (mem_wb_done_valid),
      .mem_wb_done        (mem_wb_done),
      .mem_wb_merged_valid(mem_wb_merged_valid),
      .mem_wb_merged_idx  (mem_wb_merged_idx),
      .mem_wb_lost_valid  (mem_wb_lost_valid),
      .mem_wb_lost_line   (mem_wb_lost_line),
      .overflow           (wb_overflow),
      .err_valid          (wb_err_valid),
      .err_line           (wb_err_line)
  );

  // Result, errors and events
  assign dir_res_valid = commit_d3;
  assign dir_res = res_d3;
  assign dir_res_prov = prov_d3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_overflow_q <= 1'b0;
    end else begin
      wb_overflow_q <= wb_overflow;
    end
  end

  always_ff @(posedge clk) begin
    if (wb_err_valid) begin
      wb_err_line_q <= wb_err_line;
    end
  end

  // A lookup's errors, a metadata write that failed twice, the overflow of the holders-unknown
  // table and a lookup's failed state row are separate sources, because they can be ERR_META in
  // one cycle. The overflow is set by a failed write and seen one cycle later, so it names that
  // write's line.
  always_comb begin
    dir_ras_err                 = '0;
    dir_ras_err.hit[ERR_DIR_CE] = valid_d3 && ce_d3;
    dir_ras_err.hit[ERR_DIR_UE] = valid_d3 && ue_d3;
    dir_ras_err.hit[ERR_PROTO]  = commit_d3 && proto_err_d3;
    dir_ras_err.hit[ERR_META]   = commit_d3 && meta_err_d3;
    dir_ras_err.line_addr       = res_d3.line_addr;
    dir_ras_err.agent           = res_d3.req_agent;

    dir_wb_ras_err               = '0;
    dir_wb_ras_err.hit[ERR_META] = wb_err_valid;
    dir_wb_ras_err.line_addr     = wb_err_line;
    dir_wb_ras_err.agent         = HOME_ID;

    dir_overflow_ras_err               = '0;
    dir_overflow_ras_err.hit[ERR_META] = wb_overflow && !wb_overflow_q;
    dir_overflow_ras_err.line_addr     = wb_err_line_q;
    dir_overflow_ras_err.agent         = HOME_ID;

    dir_meta_ras_err               = '0;
    dir_meta_ras_err.hit[ERR_META] = commit_d3 && meta_row_err_d3;
    dir_meta_ras_err.line_addr     = res_d3.line_addr;
    dir_meta_ras_err.agent         = res_d3.req_agent;
  end

  always_comb begin
    dir_perf                = '0;
    dir_perf[PERF_DIR_HIT]  = commit_d3 && res_d3.hit;
    dir_perf[PERF_DIR_MISS] = commit_d3 && !res_d3.hit && !own_prov_d3;
    dir_perf[PERF_DIR_PARK] = valid_d3 && park_d3;
    dir_perf[PERF_EVICT]    = valid_d3 && victim_wb_d3;
    dir_perf[PERF_DIR_PASS] = valid_d0;
  end

  // Row padding and the hit entry's tag are not read, the queue count and victim flag are for
  // the bound checker, and the spare bits of the SF-sized queue are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  assign unused_bits = ^{cfg.md_enable, cfg.inject_io_be, cfg.inject_wq_be, cfg.inject_commit,
      cfg.irq_enable, ram_rd_data[MD_ROW_W-1:MD_ROW_USED_W], hit_entry_d2.tag, wq_count, victim_free_d2,
      wq_drain_row, wq_drain_code, table_busy_d1,
      row_meta_d2.plru[SF_PLRU_W-1:PLRU_W],
      trk_mem_rd, mem_trk_rd_done_id};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
