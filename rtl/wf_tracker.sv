// Wainfleet-HN transaction tracker: 128 entries, one allocation per cycle.
// Each request is chained behind the last entry for its line that still waits for an answer, or
// becomes the line's head, which reads memory speculatively and looks up the directory. The commit result sets the
// flags the entry waits on, schedulers drive every outbound port from them, and an entry
// completes when its flags clear, wakes its successor, and is released once memory lets go.
// Up to two free entries are held for evictions, which borrow only their data slots and are
// released on a port of their own.
module wf_tracker
  import wf_pkg::*;
#(
    parameter variant_e VARIANT = VAR_SF
) (
    input logic clk,
    input logic rst_n,

    input  logic                       ing_trk_req_valid,
    input  ing_req_t                   ing_trk_req,
    output logic      [NUM_RPOOLS-1:0] trk_ing_room,
    output logic      [NUM_RPOOLS-1:0] trk_ing_admit,
    input  logic                       ing_trk_retry_valid,
    input  req_pool_e                  ing_trk_retry_rpool,
    input  logic                       ing_trk_grant_valid,
    input  req_pool_e                  ing_trk_grant_rpool,
    // Tied off where a testbench has no ingress that cancels grants
    input  logic                       ing_trk_cancel_valid = 1'b0,
    input  req_pool_e                  ing_trk_cancel_rpool = RPOOL_VICTIM,
    input  logic                       ing_trk_rsp_valid,
    // A CompAck carries no state or count
    /* verilator lint_off UNUSEDSIGNAL */
    input  rsp_msg_t                   ing_trk_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  trk_id_t                    ing_datchk_id,
    input  agent_id_t                  ing_datchk_src,
    output logic                       trk_ing_datchk_ok,
    output logic [BEATS-1:0]           trk_ing_datchk_beats,
    output line_addr_t                 trk_ing_datchk_line,
    input  trk_id_t                    ing_trk_rsp_err_id = '0,
    output line_addr_t                 trk_ing_rsp_err_line,
    input  logic                       ing_dat_done_valid,
    // Pulled data only counts beats, poison travels with the slot
    /* verilator lint_off UNUSEDSIGNAL */
    input  dat_done_t                  ing_dat_done,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic        trk_dir_req_valid,
    output dir_lookup_t trk_dir_req,
    input  logic        dir_trk_req_ready,
    input  logic        dir_trk_reissue_valid = 1'b0,
    input  trk_id_t     dir_trk_reissue_id = '0,
    input  logic        dir_res_valid,
    input  dir_result_t dir_res,
    // MD only: a provisional result, and the confirmation that commits it
    input  logic        dir_res_prov = 1'b0,
    input  logic        dir_confirm_valid = 1'b0,
    input  trk_id_t     dir_confirm_id = '0,
    output logic        trk_dir_cmpl_valid,
    output trk_id_t     trk_dir_cmpl_id,
    input  logic        dir_trk_rd_valid,
    input  trk_id_t     dir_trk_rd_id,
    output logic        trk_dir_rd_taken,
    output trk_vec_t    trk_dir_kill_hit,

    input logic      snp_trk_done_valid,
    input snp_done_t snp_trk_done,

    output logic         trk_mem_rd_valid,
    output mem_rd_req_t  trk_mem_rd,
    input  logic         mem_trk_rd_ready,
    output logic         trk_mem_drop_valid,
    output trk_id_t      trk_mem_drop_id,
    output logic         trk_mem_wr_valid,
    output mem_wr_req_t  trk_mem_wr,
    input  logic         mem_trk_wr_ready,
    input  logic         mem_trk_rdata_valid,
    // A read error is carried as poison in the slot
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_trk_evt_t mem_trk_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         mem_trk_rd_done_valid,
    input  trk_id_t      mem_trk_rd_done_id,
    input  logic         mem_trk_wr_held_valid,
    input  trk_id_t      mem_trk_wr_held_id,
    input  logic         mem_trk_wr_free_valid,
    input  trk_id_t      mem_trk_wr_free_id,

    input logic       evc_trk_kill_valid,
    input line_addr_t evc_trk_kill_line,

    output logic       [EVC_HELD_CNT_W-1:0] trk_dir_evc_held,
    output trk_id_t                         trk_dir_evc_id,
    input  logic                            dir_trk_evc_valid,
    // The holders of the evicted line are for the eviction engine
    /* verilator lint_off UNUSEDSIGNAL */
    input  evict_req_t                      dir_trk_evc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            evc_trk_rel_valid,
    input  trk_id_t                         evc_trk_rel_id,

    output logic       trk_io_arrive_valid,
    output io_arrive_t trk_io_arrive,
    output line_addr_t trk_io_arrive_line,
    input  logic       io_trk_link_now,
    input  logic       io_trk_ordered,
    input  logic       io_trk_link_valid,
    input  trk_id_t    io_trk_link_id,
    output logic       trk_io_link_ready,
    input  logic       io_trk_lookup_now,
    input  trk_vec_t   io_trk_lookup,
    input  trk_vec_t   io_trk_turn,
    output logic       trk_io_done_valid,
    output trk_id_t    trk_io_done_id,

    output logic       trk_atm_alloc_valid,
    output atm_alloc_t trk_atm_alloc,
    input  logic       atm_trk_room,
    output logic       trk_atm_start_valid,
    output trk_id_t    trk_atm_start_id,
    input  logic       atm_trk_start_ready,
    input  logic       atm_trk_done_valid,
    input  atm_done_t  atm_trk_done,

    output logic         trk_egr_dat_valid,
    output dat_rsp_req_t trk_egr_dat,
    input  logic         egr_trk_dat_ready,
    input  logic         egr_trk_dat_sent_valid,
    input  trk_id_t      egr_trk_dat_sent_id,
    output logic         trk_egr_rsp_valid,
    output rsp_msg_t     trk_egr_rsp,
    input  logic         egr_trk_rsp_ready,

    // Lines of the entries named by the snoop engine's errors, tied off without a snoop engine
    input  trk_id_t    snp_trk_rsp_err_id = '0,
    output line_addr_t trk_snp_rsp_err_line,
    input  trk_id_t    snp_trk_dat_err_id = '0,
    output line_addr_t trk_snp_dat_err_line,

    output logic                      trk_buf_alloc_valid,
    output trk_id_t                   trk_buf_alloc_id,
    output logic      [TRK_CNT_W-1:0] trk_ras_active,
    output err_evt_t                  trk_ras_err,
    output perf_vec_t                 trk_perf
);

  localparam int unsigned N = TRK_ENTRIES;

  // Entry state
  trk_vec_t ent_valid;
  trk_vec_t ent_tail;
  trk_vec_t ent_succ_valid;
  trk_vec_t ent_match;
  trk_vec_t ent_rd_spec;
  trk_vec_t ent_ack_wait;
  trk_vec_t ent_pull_open;
  logic [BEATS-1:0] ent_pull_beats[N];
  trk_vec_t ent_rsp_pull;
  trk_id_t ent_succ[N];
  line_addr_t ent_line[N];
  req_opcode_e ent_opcode[N];
  agent_id_t ent_agent[N];
  agent_txn_t ent_txn[N];
  pool_e ent_pool[N];
  grant_state_e ent_grant[N];
  ack_cnt_t ent_ack_cnt[N];
  rsp_opcode_e ent_rsp_opcode[N];

  // Scheduler candidates and takes
  trk_vec_t cand_lk;
  trk_vec_t cand_rd;
  trk_vec_t cand_drop;
  trk_vec_t cand_wr;
  trk_vec_t cand_dat;
  trk_vec_t cand_rsp;
  trk_vec_t cand_cmpl;
  trk_vec_t cand_rel;
  trk_vec_t cand_rel_next;
  trk_vec_t cand_atm;
  trk_vec_t atm_take;
  trk_vec_t atm_done_vec;
  trk_vec_t lk_take;
  trk_vec_t rd_take;
  trk_vec_t drop_take;
  trk_vec_t wr_take;
  trk_vec_t dat_take;
  trk_vec_t rsp_take;
  trk_vec_t cmpl_take;
  trk_vec_t rel_take;
  logic alloc_lk_taken;
  logic alloc_rd_taken;
  logic drop_out_valid;
  logic drop_squash_q;

  // Port events per entry
  trk_vec_t alloc_vec;
  trk_vec_t link_vec;
  trk_vec_t alloc_link_vec;
  trk_vec_t defer_link_vec;
  trk_vec_t defer_id_vec;
  trk_vec_t wake_vec;
  trk_vec_t res_vec;
  trk_vec_t rd_acc_vec;
  trk_vec_t rd_data_vec;
  trk_vec_t rd_done_vec;
  trk_vec_t wr_held_vec;
  trk_vec_t wr_free_vec;
  trk_vec_t dat_sent_vec;
  trk_vec_t pull_acc_vec;
  trk_vec_t rsp_acc_vec;
  logic rsp_out_pull;
  trk_vec_t ack_vec;
  trk_vec_t snp_vec;
  trk_vec_t pull_vec;

  // Scheduler payloads
  dir_lookup_t lk_data[N];
  mem_rd_req_t rd_data[N];
  trk_id_t id_data[N];
  mem_wr_req_t wr_data[N];
  dat_rsp_req_t dat_data[N];
  rsp_msg_t rsp_data[N];
  dir_lookup_t alloc_lookup;
  mem_rd_req_t alloc_read_req;
  trk_id_t rd_out_id;
  trk_id_t rsp_out_id;

  // Allocation and chain search
  line_addr_t alloc_line;
  trk_vec_t alloc_match;
  logic alloc_head;
  logic alloc_read;
  logic alloc_io_write;
  logic alloc_linked;
  logic alloc_lk_ok;

  // Late links of I/O writes, on a search port of their own
  trk_vec_t ent_defer_match;
  trk_vec_t defer_match;
  line_addr_t defer_line;
  logic defer_head;
  logic defer_same_line;

  // Atomics
  trk_vec_t ent_atomic;
  atm_op_t ent_atm_op[N];
  line_ofs_t ent_atm_offset[N];
  trk_vec_t atm_alloc_vec;
  logic alloc_kill;
  logic alloc_spec;
  pool_e alloc_pool;
  trk_vec_t valid_n;
  trk_vec_t free_vec_n;
  trk_vec_t free_onehot_n;
  trk_id_t free_id_n;
  trk_id_t free_id_q;

  // Entries held for evictions, oldest first
  trk_id_t held_id_q[EVC_HELD];
  trk_id_t held_id_n[EVC_HELD];
  pool_e held_pool_q[EVC_HELD];
  pool_e held_pool_n[EVC_HELD];
  logic [EVC_HELD_CNT_W-1:0] held_count_q;
  logic [EVC_HELD_CNT_W-1:0] held_left;
  trk_vec_t held_vec_q;
  trk_vec_t held_vec_n;
  trk_vec_t hold_cand;
  trk_vec_t hold_cand_rev;
  trk_vec_t hold_pick_rev;
  trk_vec_t hold_vec;
  trk_id_t hold_id;
  logic hold_want;
  logic hold_take;
  pool_e hold_pool;
  trk_vec_t evc_take_vec;
  trk_vec_t evc_rel_vec;
  pool_e evc_rel_pool;
  logic evc_free_valid_q;
  trk_id_t evc_free_id_q;
  pool_e evc_free_pool_q;
  trk_vec_t evc_free_vec;

  // Completion, wake and release
  trk_id_t cmpl_succ;
  logic cmpl_succ_valid;
  logic rel_valid;
  trk_id_t rel_id;
  pool_e rel_pool;

  // Inbound responses
  trk_id_t ack_id;
  logic ack_ok;
  logic ack_bad;

  // Pools and counters
  logic [TRK_CNT_W-1:0] active_q;
  err_evt_t err_q;

  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  trk_vec_t ent_head;
  trk_vec_t ent_committed;
  trk_vec_t ent_prov;
  trk_vec_t ent_completed;
  trk_vec_t ent_kill_hit;
  trk_vec_t ent_rd_busy;
  trk_vec_t ent_early_ok;
  trk_vec_t early_rd_vec;
  trk_vec_t ent_evc;
  trk_vec_t ent_unlinked;
  logic free_any_q;
  logic [TRK_CNT_W-1:0] pool_used[NUM_POOLS];
  logic [TRK_CNT_W-1:0] pool_grant_rsv[NUM_RPOOLS];
  logic [TRK_CNT_W-1:0] pool_grant_shr[NUM_RPOOLS];
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic trk_vec_t id_decode(logic valid, trk_id_t id);
    trk_vec_t vec;
    vec = '0;
    vec[id] = valid;
    return vec;
  endfunction

  // Allocation and chain search
  assign alloc_line = ing_trk_req.msg.addr[ADDR_W-1:LINE_OFS_W];
  assign alloc_match = ent_match;
  assign alloc_vec = id_decode(ing_trk_req_valid, free_id_q);
  assign alloc_read = (ing_trk_req.msg.opcode == REQ_READ_SHARED)
      || (ing_trk_req.msg.opcode == REQ_READ_UNIQUE) || (ing_trk_req.msg.opcode == REQ_IO_READ)
      || (ing_trk_req.msg.opcode == REQ_ATOMIC);

  // An I/O write takes its entry at once and links when wf_io_order says so
  assign alloc_io_write = (ing_trk_req.msg.opcode == REQ_IO_WRITE)
      || (ing_trk_req.msg.opcode == REQ_IO_WRITE_PARTIAL);
  assign alloc_linked = !alloc_io_write || io_trk_link_now;
  assign alloc_lk_ok = !alloc_io_write || io_trk_lookup_now;
  assign trk_io_arrive_valid = ing_trk_req_valid && alloc_io_write;
  assign trk_io_arrive = '{
          trk_id: free_id_q,
          io_agent: io_agent_t'(ing_trk_req.msg.src - AGENT_W'(IO_AGENT_BASE)),
          seq: ing_trk_req.msg.io_seq,
          partial: (ing_trk_req.msg.opcode == REQ_IO_WRITE_PARTIAL)
      };
  assign trk_io_arrive_line = alloc_line;

  // A late link goes ahead of this cycle's allocation, so a new request for the same line
  // links behind the late one
  assign trk_io_link_ready = 1'b1;
  assign defer_line = ent_line[io_trk_link_id];
  assign defer_match = ent_defer_match;
  assign defer_head = (defer_match == '0);
  assign defer_link_vec = io_trk_link_valid ? (defer_match & ent_tail) : '0;
  assign defer_same_line = io_trk_link_valid && (defer_line == alloc_line);

  assign alloc_head = alloc_linked && (alloc_match == '0) && !defer_same_line;
  assign defer_id_vec = id_decode(1'b1, io_trk_link_id);
  assign alloc_link_vec = defer_same_line ? defer_id_vec : (alloc_match & ent_tail);
  assign link_vec = (ing_trk_req_valid && alloc_linked) ? alloc_link_vec : '0;
  assign alloc_kill = evc_trk_kill_valid && (evc_trk_kill_line == alloc_line);
  assign alloc_spec = ing_trk_req_valid && alloc_head && alloc_read && !alloc_kill;

  assign alloc_lookup = '{
          trk_id: free_id_q,
          opcode: ing_trk_req.msg.opcode,
          req_agent: ing_trk_req.msg.src,
          req_txn: ing_trk_req.msg.txn,
          line_addr: alloc_line
      };
  assign alloc_read_req = '{
          trk_id: free_id_q,
          line_addr: alloc_line,
          spec: 1'b1,
          meta_only: 1'b0
      };

  // Free entry for the next cycle, picked from the next valid vector without held entries
  assign valid_n = (ent_valid | alloc_vec | evc_take_vec) & ~rel_take & ~evc_free_vec;
  assign free_vec_n = ~valid_n & ~held_vec_n;
  assign free_onehot_n = free_vec_n & (~free_vec_n + 1'b1);

  always_comb begin
    free_id_n = '0;
    foreach (free_onehot_n[i]) begin
      free_id_n = free_id_n | (free_onehot_n[i] ? TRK_ID_W'(i) : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_id_q  <= '0;
      free_any_q <= 1'b1;
    end else begin
      free_id_q  <= free_id_n;
      free_any_q <= (free_vec_n != '0);
    end
  end

  // The data buffer clears the poison of an allocated slot
  assign trk_buf_alloc_valid = ing_trk_req_valid;
  assign trk_buf_alloc_id = free_id_q;

  // Eviction entries. A held entry is refilled from the top of the free entries, away from the
  // allocation's pick at the bottom. Both take the same entry only when it is the last free one,
  // and the pool accounting never lets a hold and an allocation share it.
  assign evc_take_vec = id_decode(dir_trk_evc_valid, dir_trk_evc.trk_id);
  assign evc_rel_vec = id_decode(evc_trk_rel_valid, evc_trk_rel_id);
  assign hold_cand = ~ent_valid & ~held_vec_q;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      hold_cand_rev[i] = hold_cand[N-1-i];
    end
  end

  assign hold_pick_rev = hold_cand_rev & (~hold_cand_rev + 1'b1);

  always_comb begin
    hold_id = '0;
    for (int i = 0; i < N; i++) begin
      hold_vec[i] = hold_pick_rev[N-1-i];
      hold_id = hold_id | (hold_vec[i] ? TRK_ID_W'(i) : '0);
    end
  end

  assign held_left  = held_count_q - EVC_HELD_CNT_W'(dir_trk_evc_valid);
  assign hold_want  = (held_left < EVC_HELD_CNT_W'(EVC_HELD)) && (hold_cand != '0);
  assign held_vec_n = (held_vec_q & ~evc_take_vec) | (hold_take ? hold_vec : '0);

  // A take shifts the held entries down, and a new one joins behind them
  always_comb begin
    held_id_n   = held_id_q;
    held_pool_n = held_pool_q;
    if (dir_trk_evc_valid) begin
      for (int k = 0; k < EVC_HELD - 1; k++) begin
        held_id_n[k]   = held_id_q[k+1];
        held_pool_n[k] = held_pool_q[k+1];
      end
    end
    for (int k = 0; k < EVC_HELD; k++) begin
      if (hold_take && (held_left == EVC_HELD_CNT_W'(k))) begin
        held_id_n[k]   = hold_id;
        held_pool_n[k] = hold_pool;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_id_q <= '{default: '0};
      held_pool_q <= '{default: POOL_EVICT};
      held_count_q <= '0;
      held_vec_q <= '0;
    end else begin
      held_id_q <= held_id_n;
      held_pool_q <= held_pool_n;
      held_count_q <= held_left + EVC_HELD_CNT_W'(hold_take);
      held_vec_q <= held_vec_n;
    end
  end

  assign trk_dir_evc_held = held_count_q;
  assign trk_dir_evc_id   = held_id_q[0];

  // Eviction releases. The entry and its pool are freed in the cycle after the engine lets go,
  // from registers, so the engine's pick stays off the room flags. Requests release through the
  // pick at one per cycle, and evictions beside them would otherwise take that turn.
  always_comb begin
    evc_rel_pool = POOL_SHARED;
    for (int i = 0; i < N; i++) begin
      evc_rel_pool = pool_e'(evc_rel_pool | (evc_rel_vec[i] ? ent_pool[i] : '0));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evc_free_valid_q <= 1'b0;
      evc_free_id_q    <= '0;
      evc_free_pool_q  <= POOL_SHARED;
    end else begin
      evc_free_valid_q <= evc_trk_rel_valid;
      if (evc_trk_rel_valid) begin
        evc_free_id_q   <= evc_trk_rel_id;
        evc_free_pool_q <= evc_rel_pool;
      end
    end
  end

  assign evc_free_vec = id_decode(evc_free_valid_q, evc_free_id_q);

  // Pools
  wf_trk_pool u_pool (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (ing_trk_req_valid),
      .alloc_rpool  (ing_trk_req.rpool),
      .alloc_granted(ing_trk_req.msg.granted),
      .alloc_pool   (alloc_pool),
      .grant_valid  (ing_trk_grant_valid),
      .grant_rpool  (ing_trk_grant_rpool),
      .cancel_valid (ing_trk_cancel_valid),
      .cancel_rpool (ing_trk_cancel_rpool),
      .retry_valid  (ing_trk_retry_valid),
      .retry_rpool  (ing_trk_retry_rpool),
      .rel_valid    (rel_valid),
      .rel_pool     (rel_pool),
      .evc_rel_valid(evc_free_valid_q),
      .evc_rel_pool (evc_free_pool_q),
      .hold_want    (hold_want),
      .hold_take    (hold_take),
      .hold_pool    (hold_pool),
      .room         (trk_ing_room),
      .admit        (trk_ing_admit),
      .used         (pool_used),
      .grant_rsv    (pool_grant_rsv),
      .grant_shr    (pool_grant_shr)
  );

  // Port events
  assign res_vec = id_decode(dir_res_valid, dir_res.trk_id);
  assign rd_acc_vec = id_decode(trk_mem_rd_valid && mem_trk_rd_ready, rd_out_id);
  assign rd_data_vec = id_decode(mem_trk_rdata_valid, mem_trk_rdata.trk_id);
  assign rd_done_vec = id_decode(mem_trk_rd_done_valid, mem_trk_rd_done_id);
  assign wr_held_vec = id_decode(mem_trk_wr_held_valid, mem_trk_wr_held_id);
  assign wr_free_vec = id_decode(mem_trk_wr_free_valid, mem_trk_wr_free_id);
  assign dat_sent_vec = id_decode(egr_trk_dat_sent_valid, egr_trk_dat_sent_id);
  assign rsp_out_pull = (trk_egr_rsp.opcode == RSP_DATA_PULL);
  assign pull_acc_vec = id_decode(
      trk_egr_rsp_valid && egr_trk_rsp_ready && rsp_out_pull, rsp_out_id
  );
  assign rsp_acc_vec = id_decode(
      trk_egr_rsp_valid && egr_trk_rsp_ready && !rsp_out_pull, rsp_out_id
  );
  assign snp_vec = id_decode(snp_trk_done_valid, snp_trk_done.trk_id);
  assign pull_vec = id_decode(
      ing_dat_done_valid && (ing_dat_done.opcode == DAT_WR_DATA), ing_dat_done.trk_id
  );

  // An I/O write is done for its agent's order as its COMP goes to the egress. The completion
  // pick can lag that by many cycles, and the agent may send its next write as soon as the COMP
  // arrives.
  assign trk_io_done_valid = trk_egr_rsp_valid && egr_trk_rsp_ready
      && (trk_egr_rsp.opcode == RSP_COMP);
  assign trk_io_done_id = rsp_out_id;

  // CompAck must come from the requester of an entry waiting for one
  assign ack_id = ing_trk_rsp.txn[TRK_ID_W-1:0];
  assign ack_ok = ing_trk_rsp_valid && (ing_trk_rsp.opcode == RSP_COMP_ACK)
      && (ing_trk_rsp.txn[AGENT_TXN_W-1:TRK_ID_W] == '0) && ent_valid[ack_id]
      && ent_ack_wait[ack_id] && (ent_agent[ack_id] == ing_trk_rsp.src);
  assign ack_bad = ing_trk_rsp_valid && !ack_ok;
  assign ack_vec = id_decode(ack_ok, ack_id);

  // Atomics: a row of the operand table is taken with the DATA_PULL
  assign atm_done_vec = id_decode(atm_trk_done_valid, atm_trk_done.trk_id);
  assign atm_alloc_vec = rsp_take & ent_rsp_pull & ent_atomic;
  assign trk_atm_alloc_valid = (atm_alloc_vec != '0);

  always_comb begin
    trk_atm_alloc = '0;
    for (int i = 0; i < N; i++) begin
      trk_atm_alloc.trk_id    = trk_atm_alloc.trk_id | (atm_alloc_vec[i] ? TRK_ID_W'(i) : '0);
      trk_atm_alloc.op        = trk_atm_alloc.op | (atm_alloc_vec[i] ? ent_atm_op[i] : '0);
      trk_atm_alloc.offset    = trk_atm_alloc.offset | (atm_alloc_vec[i] ? ent_atm_offset[i] : '0);
      trk_atm_alloc.line_addr = trk_atm_alloc.line_addr | (atm_alloc_vec[i] ? ent_line[i] : '0);
      trk_atm_alloc.agent     = trk_atm_alloc.agent | (atm_alloc_vec[i] ? ent_agent[i] : '0);
    end
  end

  // Pulled data is expected once the DATA_PULL has gone out
  assign trk_ing_datchk_ok = ent_valid[ing_datchk_id] && ent_pull_open[ing_datchk_id]
      && (ent_agent[ing_datchk_id] == ing_datchk_src);
  assign trk_ing_datchk_beats = ent_pull_beats[ing_datchk_id];

  // Read of a head that waits for its metadata in MD, taken if the entry has none
  assign early_rd_vec = id_decode(dir_trk_rd_valid, dir_trk_rd_id);
  assign trk_dir_rd_taken = dir_trk_rd_valid && ent_early_ok[dir_trk_rd_id];

  // MD: entries whose line a writeback kills, for the metadata table
  assign trk_dir_kill_hit = ent_kill_hit;

  // Entry array
  for (genvar i = 0; i < N; i++) begin : g_ent
    wf_trk_entry #(
        .KILL_DATA(VARIANT == VAR_SF)
    ) u_ent (
        .clk           (clk),
        .rst_n         (rst_n),
        .alloc         (alloc_vec[i]),
        .alloc_req     (ing_trk_req),
        .alloc_pool    (alloc_pool),
        .alloc_head    (alloc_head),
        .alloc_linked  (alloc_linked),
        .alloc_ordered (alloc_io_write && io_trk_ordered),
        .alloc_spec    (alloc_spec),
        .alloc_lk_taken(alloc_lk_taken),
        .alloc_rd_taken(alloc_rd_taken),
        .search_line   (alloc_line),
        .search_match  (ent_match[i]),
        .link          (link_vec[i] || defer_link_vec[i]),
        .link_id       (defer_link_vec[i] ? io_trk_link_id : free_id_q),
        .wake          (wake_vec[i]),
        .defer_link    (io_trk_link_valid && (io_trk_link_id == TRK_ID_W'(i))),
        .defer_head    (defer_head),
        .defer_line    (defer_line),
        .defer_match   (ent_defer_match[i]),
        .io_lookup     (io_trk_lookup[i]),
        .io_turn       (io_trk_turn[i]),
        .kill_valid    (evc_trk_kill_valid),
        .kill_line     (evc_trk_kill_line),
        .kill_hit      (ent_kill_hit[i]),
        .evc_take      (evc_take_vec[i]),
        .evc_line      (dir_trk_evc.line_addr),
        .evc_pool      (held_pool_q[0]),
        .evc_free      (evc_free_vec[i]),
        .res           (res_vec[i]),
        .res_data      (dir_res),
        .res_prov      (dir_res_prov),
        .confirm       (dir_confirm_valid && (dir_confirm_id == TRK_ID_W'(i))),
        .cmpl_take     (cmpl_take[i]),
        .rel_take      (rel_take[i]),
        .lk_take       (lk_take[i]),
        .lk_reissue    (dir_trk_reissue_valid && (dir_trk_reissue_id == TRK_ID_W'(i))),
        .early_rd      (early_rd_vec[i]),
        .early_rd_ok   (ent_early_ok[i]),
        .rd_take       (rd_take[i]),
        .rd_acc        (rd_acc_vec[i]),
        .rd_data       (rd_data_vec[i]),
        .rd_done       (rd_done_vec[i]),
        .drop_take     (drop_take[i]),
        .wr_take       (wr_take[i]),
        .wr_held       (wr_held_vec[i]),
        .wr_free       (wr_free_vec[i]),
        .dat_take      (dat_take[i]),
        .dat_sent      (dat_sent_vec[i]),
        .rsp_take      (rsp_take[i]),
        .pull_acc      (pull_acc_vec[i]),
        .rsp_acc       (rsp_acc_vec[i]),
        .ack           (ack_vec[i]),
        .snp_done      (snp_vec[i]),
        .snp_dirty     (snp_trk_done.dirty),
        .pull_valid    (pull_vec[i]),
        .pull_beat     (ing_dat_done.beat),
        .atm_room      (atm_trk_room),
        .atm_take      (atm_take[i]),
        .atm_done      (atm_done_vec[i]),
        .atm_err       (atm_trk_done.err),
        .valid         (ent_valid[i]),
        .head          (ent_head[i]),
        .tail          (ent_tail[i]),
        .committed     (ent_committed[i]),
        .prov          (ent_prov[i]),
        .completed     (ent_completed[i]),
        .succ_valid    (ent_succ_valid[i]),
        .succ          (ent_succ[i]),
        .line          (ent_line[i]),
        .opcode        (ent_opcode[i]),
        .agent         (ent_agent[i]),
        .txn           (ent_txn[i]),
        .pool          (ent_pool[i]),
        .grant         (ent_grant[i]),
        .ack_cnt       (ent_ack_cnt[i]),
        .rsp_opcode    (ent_rsp_opcode[i]),
        .rd_spec       (ent_rd_spec[i]),
        .ack_wait      (ent_ack_wait[i]),
        .pull_open     (ent_pull_open[i]),
        .pull_beats    (ent_pull_beats[i]),
        .rsp_pull      (ent_rsp_pull[i]),
        .rd_busy       (ent_rd_busy[i]),
        .evc           (ent_evc[i]),
        .unlinked      (ent_unlinked[i]),
        .atm_op        (ent_atm_op[i]),
        .atm_offset    (ent_atm_offset[i]),
        .cand_lk       (cand_lk[i]),
        .cand_rd       (cand_rd[i]),
        .cand_drop     (cand_drop[i]),
        .cand_wr       (cand_wr[i]),
        .cand_dat      (cand_dat[i]),
        .cand_rsp      (cand_rsp[i]),
        .cand_atm      (cand_atm[i]),
        .cand_cmpl     (cand_cmpl[i]),
        .cand_rel      (cand_rel[i]),
        .cand_rel_next (cand_rel_next[i])
    );

    assign lk_data[i] = '{
            trk_id: TRK_ID_W'(i),
            opcode: ent_opcode[i],
            req_agent: ent_agent[i],
            req_txn: ent_txn[i],
            line_addr: ent_line[i]
        };
    assign rd_data[i] = '{
            trk_id: TRK_ID_W'(i),
            line_addr: ent_line[i],
            spec: ent_rd_spec[i],
            meta_only: 1'b0
        };
    assign id_data[i] = TRK_ID_W'(i);
    assign ent_atomic[i] = (ent_opcode[i] == REQ_ATOMIC);
    assign wr_data[i] = '{
            trk_id: TRK_ID_W'(i),
            line_addr: ent_line[i],
            be: '1,
            meta_valid: 1'b0,
            meta_only: 1'b0,
            meta: '0
        };
    assign dat_data[i] = '{
            slot: TRK_ID_W'(i),
            tgt: ent_agent[i],
            txn: ent_txn[i],
            opcode: DAT_COMP_DATA,
            state: ent_grant[i],
            ack_cnt: ent_ack_cnt[i]
        };
    // DATA_PULL first, then the final response of the commit
    always_comb begin
      rsp_data[i] = '{
          src: HOME_ID,
          tgt: ent_agent[i],
          opcode: ent_rsp_opcode[i],
          txn: ent_txn[i],
          home_txn: TRK_ID_W'(i),
          state: ent_grant[i],
          ack_cnt: ent_ack_cnt[i]
      };
      if (ent_rsp_pull[i]) begin
        rsp_data[i].opcode  = RSP_DATA_PULL;
        rsp_data[i].state   = GS_I;
        rsp_data[i].ack_cnt = '0;
      end else if (ent_rsp_opcode[i] == RSP_ERR) begin
        rsp_data[i].home_txn = '0;
      end
    end
  end

  // Schedulers without a bypass leave its take open, and out_id is left open where the
  // payload already names the entry
  /* verilator lint_off PINCONNECTEMPTY */

  // Lookups: new heads straight from allocation, woken heads from the array
  wf_trk_sched #(
      .T(dir_lookup_t),
      .N(N)
  ) u_lk_sched (
      .clk      (clk),
      .rst_n    (rst_n),
      .cand     (cand_lk),
      .cand_data(lk_data),
      .byp_valid(ing_trk_req_valid && alloc_head && alloc_lk_ok),
      .byp_data (alloc_lookup),
      .byp_id   (free_id_q),
      .take     (lk_take),
      .byp_take (alloc_lk_taken),
      .out_valid(trk_dir_req_valid),
      .out_data (trk_dir_req),
      .out_id   (),
      .out_ready(dir_trk_req_ready)
  );

  // Memory reads: speculative reads straight from allocation, the rest from the array
  wf_trk_sched #(
      .T(mem_rd_req_t),
      .N(N)
  ) u_rd_sched (
      .clk      (clk),
      .rst_n    (rst_n),
      .cand     (cand_rd),
      .cand_data(rd_data),
      .byp_valid(alloc_spec),
      .byp_data (alloc_read_req),
      .byp_id   (free_id_q),
      .take     (rd_take),
      .byp_take (alloc_rd_taken),
      .out_valid(trk_mem_rd_valid),
      .out_data (trk_mem_rd),
      .out_id   (rd_out_id),
      .out_ready(mem_trk_rd_ready)
  );

  // Drops of unwanted reads. The pick leaves out the late R data, so a drop picked in the
  // cycle its read data lands is squashed at the output instead.
  wf_trk_sched #(
      .T(trk_id_t),
      .N(N)
  ) u_drop_sched (
      .clk      (clk),
      .rst_n    (rst_n),
      .cand     (cand_drop),
      .cand_data(id_data),
      .byp_valid(1'b0),
      .byp_data ('0),
      .byp_id   ('0),
      .take     (drop_take),
      .byp_take (),
      .out_valid(drop_out_valid),
      .out_data (trk_mem_drop_id),
      .out_id   (),
      .out_ready(1'b1)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_squash_q <= 1'b0;
    end else begin
      drop_squash_q <= ((drop_take & rd_data_vec) != '0);
    end
  end

  assign trk_mem_drop_valid = drop_out_valid && !drop_squash_q;

  // Memory writes
  wf_trk_sched #(
      .T(mem_wr_req_t),
      .N(N)
  ) u_wr_sched (
      .clk      (clk),
      .rst_n    (rst_n),
      .cand     (cand_wr),
      .cand_data(wr_data),
      .byp_valid(1'b0),
      .byp_data ('0),
      .byp_id   ('0),
      .take     (wr_take),
      .byp_take (),
      .out_valid(trk_mem_wr_valid),
      .out_data (trk_mem_wr),
      .out_id   (),
      .out_ready(mem_trk_wr_ready)
  );

  // Data responses
  wf_trk_sched #(
      .T(dat_rsp_req_t),
      .N(N)
  ) u_dat_sched (
      .clk      (clk),
      .rst_n    (rst_n),
      .cand     (cand_dat),
      .cand_data(dat_data),
      .byp_valid(1'b0),
      .byp_data ('0),
      .byp_id   ('0),
      .take     (dat_take),
      .byp_take (),
      .out_valid(trk_egr_dat_valid),
      .out_data (trk_egr_dat),
      .out_id   (),
      .out_ready(egr_trk_dat_ready)
  );

  // Responses from the commit result
  wf_trk_sched #(
      .T(rsp_msg_t),
      .N(N)
  ) u_rsp_sched (
      .clk      (clk),
      .rst_n    (rst_n),
      .cand     (cand_rsp),
      .cand_data(rsp_data),
      .byp_valid(1'b0),
      .byp_data ('0),
      .byp_id   ('0),
      .take     (rsp_take),
      .byp_take (),
      .out_valid(trk_egr_rsp_valid),
      .out_data (trk_egr_rsp),
      .out_id   (rsp_out_id),
      .out_ready(egr_trk_rsp_ready)
  );

  // Completion: one per cycle, reported to the directory pipeline a cycle later. A backlog here
  // delays only the report and the release, because answered entries are out of the chain search.
  wf_trk_sched #(
      .T(trk_id_t),
      .N(N)
  ) u_cmpl_sched (
      .clk      (clk),
      .rst_n    (rst_n),
      .cand     (cand_cmpl),
      .cand_data(id_data),
      .byp_valid(1'b0),
      .byp_data ('0),
      .byp_id   ('0),
      .take     (cmpl_take),
      .byp_take (),
      .out_valid(trk_dir_cmpl_valid),
      .out_data (trk_dir_cmpl_id),
      .out_id   (),
      .out_ready(1'b1)
  );

  // Atomic operations, started once the operand and the old line are in the slot
  wf_trk_sched #(
      .T(trk_id_t),
      .N(N)
  ) u_atm_sched (
      .clk      (clk),
      .rst_n    (rst_n),
      .cand     (cand_atm),
      .cand_data(id_data),
      .byp_valid(1'b0),
      .byp_data ('0),
      .byp_id   ('0),
      .take     (atm_take),
      .byp_take (),
      .out_valid(trk_atm_start_valid),
      .out_data (trk_atm_start_id),
      .out_id   (),
      .out_ready(atm_trk_start_ready)
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // Wake the successor of the completing entry
  always_comb begin
    cmpl_succ = '0;
    cmpl_succ_valid = 1'b0;
    foreach (cmpl_take[i]) begin
      cmpl_succ = cmpl_succ | (cmpl_take[i] ? ent_succ[i] : '0);
      cmpl_succ_valid = cmpl_succ_valid | (cmpl_take[i] && ent_succ_valid[i]);
    end
  end

  assign wake_vec = id_decode(cmpl_succ_valid, cmpl_succ);

  // Release. The staged pick takes the 128-way search off the path into the pool room flags,
  // and picks its group winners from the next cycle's candidates, so no release is later than
  // with a flat pick. The pool counts the entry free in the same cycle as the entry array does.
  wf_trk_pick #(
      .N     (N),
      .STAGED(1'b1)
  ) u_rel_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (cand_rel),
      .req_next   (cand_rel_next),
      .advance    (rel_valid),
      .grant      (rel_take),
      .grant_valid(rel_valid),
      .grant_id   (rel_id)
  );

  always_comb begin
    rel_pool = POOL_SHARED;
    for (int i = 0; i < N; i++) begin
      rel_pool = pool_e'(rel_pool | (rel_take[i] ? ent_pool[i] : '0));
    end
  end

  // Active entries, errors and events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
      err_q    <= '0;
    end else begin
      active_q <= active_q + TRK_CNT_W'(ing_trk_req_valid) + TRK_CNT_W'(dir_trk_evc_valid)
          - TRK_CNT_W'(rel_valid) - TRK_CNT_W'(evc_free_valid_q);
      err_q.hit <= ack_bad ? NUM_ERR_CLS'(1) << ERR_PROTO : '0;
      err_q.line_addr <= ent_valid[ack_id] ? ent_line[ack_id] : '0;
      err_q.agent <= ing_trk_rsp.src;
    end
  end

  assign trk_snp_rsp_err_line = ent_valid[snp_trk_rsp_err_id] ? ent_line[snp_trk_rsp_err_id] : '0;
  assign trk_snp_dat_err_line = ent_valid[snp_trk_dat_err_id] ? ent_line[snp_trk_dat_err_id] : '0;
  assign trk_ing_rsp_err_line = ent_valid[ing_trk_rsp_err_id] ? ent_line[ing_trk_rsp_err_id] : '0;
  assign trk_ing_datchk_line = ent_valid[ing_datchk_id] ? ent_line[ing_datchk_id] : '0;

  assign trk_ras_active = active_q;
  assign trk_ras_err = err_q;

  // The ingress counts acceptances and the memory interface counts drops
  assign trk_perf = '0;

endmodule
