// Tracker unit testbench with behavioral ingress, directory, snoop, memory and egress models.
// Drivers act on the falling edge, monitors sample on the rising edge. The entry a request
// takes and the release events are read from the tracker, every expected value is the model's.

module tb_wf_tracker;
  import wf_pkg::*;

  localparam int unsigned N = TRK_ENTRIES;
  localparam int unsigned DIR_LATENCY = 3;
  localparam int unsigned DROP_DEADLINE = 4;
  localparam int unsigned LIVE_BOUND = 400;
  localparam int unsigned HANG_CYCLES = 5000;

  typedef class req_c;

  // Model records. Lint does not follow members through class handles, and the records
  // belong with the testbench that uses them.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off DECLFILENAME */
  class read_c;
    int id;
    line_addr_t line;
    bit spec;
    int acc_cyc = -1;
    int due = 0;
    bit dropped = 0;
    int data_cyc = -1;
    int done_cyc = -1;
    int unwanted_cyc = -1;
    bit late_done = 0;
    req_c owner;
  endclass

  class req_c;
    int idx;
    req_opcode_e op;
    agent_id_t src;
    agent_txn_t txn;
    line_addr_t line;
    req_pool_e rpool;
    bit granted = 0;
    int acc_cyc = -1;
    int id = -1;
    pool_e pool;
    bit head_known = 0;
    bit head_alloc = 0;
    bit killed = 0;
    int kill_cyc = -1;
    int lk_cyc = -1;
    int res_cyc = -1;
    dir_result_t res;
    bit hu = 0;
    int prov_cyc = -1;
    dir_result_t prov_res;
    int dat_cyc = -1;
    int sent_cyc = -1;
    int ack_cyc = -1;
    int snp_cyc = -1;
    bit snp_dirty = 0;
    int rsp_cyc = -1;
    int pull_cyc = -1;
    int beats_done = 0;
    int beat_cyc = -1;
    int wr_cyc = -1;
    int held_cyc = -1;
    int free_cyc = -1;
    int cmpl_cyc = -1;
    int rel_cyc = -1;
    int spec_reads = 0;
    int plain_reads = 0;
    bit late_reported = 0;
    read_c reads[$];
    bit evc = 0;
    int evc_rel_cyc = -1;
    rsp_msg_t pull_msg;
    rsp_msg_t final_msg;
    bit io_gated = 0;
    int io_open_cyc = -1;
  endclass

  class ev_c;
    int due;
    req_c r;
    int beat;
    agent_id_t src;
    agent_txn_t txn;
    rsp_opcode_e opcode;
    bit good;
    bit dirty;
    dir_lookup_t lk;
    dir_result_t res;
    bit confirm;
  endclass
  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDSIGNAL */

  // DUT ports
  logic clk;
  logic rst_n;
  logic ing_trk_req_valid;
  ing_req_t ing_trk_req;
  logic [NUM_RPOOLS-1:0] trk_ing_room;
  logic [NUM_RPOOLS-1:0] trk_ing_admit;
  logic ing_trk_retry_valid;
  req_pool_e ing_trk_retry_rpool;
  logic ing_trk_grant_valid;
  req_pool_e ing_trk_grant_rpool;
  logic ing_trk_rsp_valid;
  rsp_msg_t ing_trk_rsp;
  trk_id_t ing_datchk_id;
  agent_id_t ing_datchk_src;
  logic trk_ing_datchk_ok;
  logic ing_dat_done_valid;
  dat_done_t ing_dat_done;
  logic trk_dir_req_valid;
  dir_lookup_t trk_dir_req;
  logic dir_trk_req_ready;
  logic dir_res_valid;
  dir_result_t dir_res;
  logic dir_res_prov;
  logic dir_confirm_valid;
  trk_id_t dir_confirm_id;
  logic trk_dir_cmpl_valid;
  trk_id_t trk_dir_cmpl_id;
  logic snp_trk_done_valid;
  snp_done_t snp_trk_done;
  logic trk_mem_rd_valid;
  mem_rd_req_t trk_mem_rd;
  logic mem_trk_rd_ready;
  logic trk_mem_drop_valid;
  trk_id_t trk_mem_drop_id;
  logic trk_mem_wr_valid;
  mem_wr_req_t trk_mem_wr;
  logic mem_trk_wr_ready;
  logic mem_trk_rdata_valid;
  mem_trk_evt_t mem_trk_rdata;
  logic mem_trk_rd_done_valid;
  trk_id_t mem_trk_rd_done_id;
  logic mem_trk_wr_held_valid;
  trk_id_t mem_trk_wr_held_id;
  logic mem_trk_wr_free_valid;
  trk_id_t mem_trk_wr_free_id;
  logic evc_trk_kill_valid;
  line_addr_t evc_trk_kill_line;
  logic [EVC_HELD_CNT_W-1:0] trk_dir_evc_held;
  trk_id_t trk_dir_evc_id;
  logic dir_trk_evc_valid;
  evict_req_t dir_trk_evc;
  logic evc_trk_rel_valid;
  trk_id_t evc_trk_rel_id;
  logic trk_egr_dat_valid;
  dat_rsp_req_t trk_egr_dat;
  logic egr_trk_dat_ready;
  logic egr_trk_dat_sent_valid;
  trk_id_t egr_trk_dat_sent_id;
  logic trk_egr_rsp_valid;
  rsp_msg_t trk_egr_rsp;
  logic egr_trk_rsp_ready;
  logic trk_io_done_valid;
  trk_id_t trk_io_done_id;
  logic io_trk_ordered;
  logic io_trk_lookup_now;
  trk_vec_t io_trk_lookup;
  trk_vec_t io_trk_turn;
  logic [TRK_CNT_W-1:0] trk_ras_active;
  err_evt_t trk_ras_err;
  perf_vec_t trk_perf;

  wf_tracker u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ing_trk_req_valid     (ing_trk_req_valid),
      .ing_trk_req           (ing_trk_req),
      .trk_ing_room          (trk_ing_room),
      .trk_ing_admit         (trk_ing_admit),
      .ing_trk_retry_valid   (ing_trk_retry_valid),
      .ing_trk_retry_rpool   (ing_trk_retry_rpool),
      .ing_trk_grant_valid   (ing_trk_grant_valid),
      .ing_trk_grant_rpool   (ing_trk_grant_rpool),
      .ing_trk_rsp_valid     (ing_trk_rsp_valid),
      .ing_trk_rsp           (ing_trk_rsp),
      .ing_datchk_id         (ing_datchk_id),
      .ing_datchk_src        (ing_datchk_src),
      .trk_ing_datchk_ok     (trk_ing_datchk_ok),
      .ing_dat_done_valid    (ing_dat_done_valid),
      .ing_dat_done          (ing_dat_done),
      .trk_dir_req_valid     (trk_dir_req_valid),
      .trk_dir_req           (trk_dir_req),
      .dir_trk_req_ready     (dir_trk_req_ready),
      .dir_res_valid         (dir_res_valid),
      .dir_res               (dir_res),
      .dir_res_prov          (dir_res_prov),
      .dir_confirm_valid     (dir_confirm_valid),
      .dir_confirm_id        (dir_confirm_id),
      .trk_dir_cmpl_valid    (trk_dir_cmpl_valid),
      .trk_dir_cmpl_id       (trk_dir_cmpl_id),
      .dir_trk_rd_valid      (1'b0),
      .dir_trk_rd_id         ('0),
      .trk_dir_rd_taken      (),
      .trk_dir_kill_hit      (),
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
      .trk_io_arrive_valid   (),
      .trk_io_arrive         (),
      .trk_io_arrive_line    (),
      .io_trk_link_now       (1'b1),
      .io_trk_ordered        (io_trk_ordered),
      .io_trk_link_valid     (1'b0),
      .io_trk_link_id        ('0),
      .trk_io_link_ready     (),
      .io_trk_lookup_now     (io_trk_lookup_now),
      .io_trk_lookup         (io_trk_lookup),
      .io_trk_turn           (io_trk_turn),
      .trk_io_done_valid     (trk_io_done_valid),
      .trk_io_done_id        (trk_io_done_id),
      .trk_atm_alloc_valid   (),
      .trk_atm_alloc         (),
      .atm_trk_room          (1'b1),
      .trk_atm_start_valid   (),
      .trk_atm_start_id      (),
      .atm_trk_start_ready   (1'b1),
      .atm_trk_done_valid    (1'b0),
      .atm_trk_done          ('0),
      .trk_egr_dat_valid     (trk_egr_dat_valid),
      .trk_egr_dat           (trk_egr_dat),
      .egr_trk_dat_ready     (egr_trk_dat_ready),
      .egr_trk_dat_sent_valid(egr_trk_dat_sent_valid),
      .egr_trk_dat_sent_id   (egr_trk_dat_sent_id),
      .trk_egr_rsp_valid     (trk_egr_rsp_valid),
      .trk_egr_rsp           (trk_egr_rsp),
      .egr_trk_rsp_ready     (egr_trk_rsp_ready),
      .trk_ras_active        (trk_ras_active),
      .trk_ras_err           (trk_ras_err),
      .trk_perf              (trk_perf)
  );

  // Decision table of the directory pipeline, checked on its own against the model's rows
  req_opcode_e dd_opcode;
  agent_id_t dd_agent;
  dir_state_e dd_state;
  agent_vec_t dd_vec;
  logic dd_unknown;
  logic dd_take_way;
  logic dd_proto_err;
  dir_result_t dd;

  wf_dir_decide u_decide (
      .req_opcode     (dd_opcode),
      .req_agent      (dd_agent),
      .prev_state     (dd_state),
      .prev_vec       (dd_vec),
      .holders_unknown(dd_unknown),
      .take_way       (dd_take_way),
      .proto_err      (dd_proto_err),
      .next_state     (dd.next_state),
      .next_vec       (dd.next_vec),
      .mem_data       (dd.mem_data),
      .grant_state    (dd.grant_state),
      .ack_cnt        (dd.ack_cnt),
      .fwd            (dd.fwd),
      .fwd_opcode     (dd.fwd_opcode),
      .fwd_tgt        (dd.fwd_tgt),
      .inv_vec        (dd.inv_vec),
      .invwb_vec      (dd.invwb_vec),
      .rsp            (dd.rsp),
      .rsp_opcode     (dd.rsp_opcode),
      .data_rsp       (dd.data_rsp),
      .pull           (dd.pull),
      .compack        (dd.compack),
      .mem_write      (dd.mem_write),
      .unknown        (dd.holders_unknown)
  );

  // Knobs, set per test
  int k_req_pct;
  int k_req_total;
  int k_lines;
  int k_line_base;
  int k_w_rs;
  int k_w_ru;
  int k_w_vic;
  int k_w_upg;
  int k_w_io;
  int k_w_iow;
  bit k_io_gate;
  int k_io_open_pct;
  int k_dir_ready_pct;
  int k_rd_ready_pct;
  int k_wr_ready_pct;
  int k_dat_ready_pct;
  int k_rsp_ready_pct;
  int k_mem_lat_min;
  int k_mem_lat_max;
  int k_late_done_pct;
  int k_hu_pct;
  int k_hu_force;
  int k_dirty_force;
  int k_evc_pct;
  int k_evc_life_min;
  int k_evc_life_max;
  int k_kill_pct;
  int k_kill_plan_pct;
  int k_kill_answered_pct;
  int k_bad_ack_pct;
  int k_ack_delay;
  int k_resend_min;
  int k_resend_max;
  int k_prov_pct;
  int k_prov_confirm_pct;
  bit k_seq_lines;
  bit k_hold;
  bit k_check_spec_timing;
  bit k_check_lookup_timing;

  // Model state
  int cyc;
  int errors;
  int checks;
  int next_idx;
  req_c reqs[$];
  req_c occupant[N];
  read_c cur_read[N];
  req_c line_hist[line_addr_t][$];
  dir_state_e dir_st[line_addr_t];
  agent_vec_t dir_vec[line_addr_t];
  bit agent_line_busy[int][line_addr_t];
  agent_txn_t agent_txn_next[NUM_AGENTS];
  int m_used[NUM_POOLS];
  int m_gr[NUM_RPOOLS];
  int m_gs[NUM_RPOOLS];
  int m_held;
  pool_e m_held_pool[$];
  bit held_exp_valid;
  int held_exp;
  bit room_exp_valid;
  logic [NUM_RPOOLS-1:0] room_exp;
  logic [NUM_RPOOLS-1:0] admit_exp;
  int sent_count;
  int seq_line;
  int progress_cyc;
  bit hung;

  // Ingress model queues
  req_c new_q[$];
  req_c wait_q[NUM_RPOOLS][$];
  ev_c granted_q[$];
  int grant_rr;
  bit admit_turn;

  // Other model queues
  ev_c dir_pipe_q[$];
  ev_c prov_q[$];
  ev_c snp_q[$];
  ev_c ack_q[$];
  ev_c beat_q[$];
  ev_c sent_q[$];
  ev_c held_q[$];
  ev_c free_q[$];
  read_c mem_q[$];
  read_c late_done_q[$];
  req_c pending_head_q[$];
  ev_c kill_plan_q[$];
  ev_c evc_rel_q[$];
  int err_cyc_q[$];
  agent_id_t err_src_q[$];
  line_addr_t err_line_q[$];

  // Previous-cycle samples
  bit prev_req_valid;
  bit prev_rd_blocked;
  bit prev_lk_blocked;
  int egr_streak;
  int egr_streak_max;

  // Event counts per test, printed with the result
  int n_chained;
  int n_answered_head;
  int n_killed;
  int n_killed_spec;
  int n_kill_answered;
  int n_drops;
  int n_plain_reads;
  int n_writes;
  int n_pulls;
  int n_bad_acks;
  int n_grants;
  int n_admit_beside;
  int n_admit_at_cap;
  int n_hu;
  int n_prov;
  int n_confirm;
  int n_bypass;
  int n_upgrades;
  int n_upg_fail;
  int n_evc;
  int evc_free_id = -1;
  int n_rel_pair;
  int evc_free_next = -1;
  int n_evc_streak;
  int evc_streak;
  int n_io_done;
  int n_io_done_early;
  int n_io_open_alloc;
  int n_io_open_late;

  // Report
  string test_name;
  int tests_passed;
  int tests_failed;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR [%s] cycle %0d: %s", test_name, cyc, msg);
    end
  endtask

  task automatic check(input bit ok, input string msg);
    checks++;
    if (!ok) begin
      fail(msg);
    end
  endtask

  function automatic int urand(int lo, int hi);
    if (hi <= lo) begin
      return lo;
    end
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  // A new request of the agent for the line, to the ingress queue
  function automatic void enqueue(req_c r, int agent, line_addr_t line);
    r.src = agent_id_t'(agent);
    r.txn = agent_txn_next[agent];
    agent_txn_next[agent] = agent_txn_next[agent] + 1'b1;
    r.line = line;
    r.idx = next_idx++;
    agent_line_busy[agent][line] = 1'b1;
    new_q.push_back(r);
    sent_count++;
  endfunction

  // The requester's CompAck, due between lo and hi cycles from now
  function automatic void schedule_ack(req_c r, int lo, int hi);
    ev_c e = new;
    e.r = r;
    e.due = cyc + urand(lo, hi);
    e.src = r.src;
    e.txn = agent_txn_t'(r.id);
    e.opcode = RSP_COMP_ACK;
    e.good = 1'b1;
    ack_q.push_back(e);
  endfunction

  function automatic bit is_io_write(req_opcode_e op);
    return op == REQ_IO_WRITE || op == REQ_IO_WRITE_PARTIAL;
  endfunction

  function automatic bit is_read(req_opcode_e op);
    return op == REQ_READ_SHARED || op == REQ_READ_UNIQUE || op == REQ_IO_READ;
  endfunction

  function automatic int popcount16(agent_vec_t v);
    int n = 0;
    for (int i = 0; i < NUM_CACHE_AGENTS; i++) begin
      n += int'(v[i]);
    end
    return n;
  endfunction

  function automatic ev_c pop_due(ref ev_c q[$], input int now);
    for (int i = 0; i < q.size(); i++) begin
      if (q[i].due <= now) begin
        ev_c e = q[i];
        q.delete(i);
        return e;
      end
    end
    return null;
  endfunction

  // The entry of an event due now, left as it was when none is due
  function automatic bit pop_due_id(ref ev_c q[$], ref trk_id_t id);
    ev_c e = pop_due(q, cyc);
    if (e != null) begin
      id = trk_id_t'(e.r.id);
    end
    return e != null;
  endfunction

  // Pool model: own reserve of each request pool
  function automatic int model_own_pool(int rp);
    case (rp)
      int'(RPOOL_VICTIM): return int'(POOL_VICTIM);
      int'(RPOOL_IO0): return int'(POOL_IO0);
      int'(RPOOL_IO1): return int'(POOL_IO1);
      default: return int'(POOL_SHARED);
    endcase
  endfunction

  function automatic int model_own_size(int rp);
    case (rp)
      int'(RPOOL_VICTIM): return RSV_VICTIM;
      int'(RPOOL_IO0), int'(RPOOL_IO1): return RSV_IO;
      default: return 0;
    endcase
  endfunction

  function automatic bit model_own_room(int rp);
    return m_used[model_own_pool(rp)] + m_gr[rp] < model_own_size(rp);
  endfunction

  function automatic int shared_claim();
    int s = m_used[POOL_SHARED];
    for (int p = 0; p < NUM_RPOOLS; p++) begin
      s += m_gs[p];
    end
    return s;
  endfunction

  function automatic logic [NUM_RPOOLS-1:0] model_room();
    logic [NUM_RPOOLS-1:0] room;
    for (int p = 0; p < NUM_RPOOLS; p++) begin
      room[p] = model_own_room(p) || (shared_claim() < int'(POOL_SHARED_SIZE));
    end
    return room;
  endfunction

  // Grants a pool can still make: those owed to its retried requests, up to the cap less its
  // unspent grants
  function automatic int model_can_grant(int rp);
    int left = int'(GRANT_CAP) - m_gr[rp] - m_gs[rp];
    if (left < 0) left = 0;
    return (wait_q[rp].size() < left) ? wait_q[rp].size() : left;
  endfunction

  // Admission: unclaimed entries the pool may use against the grants it can still make
  function automatic logic [NUM_RPOOLS-1:0] model_admit();
    logic [NUM_RPOOLS-1:0] admit;
    int free;
    for (int p = 0; p < NUM_RPOOLS; p++) begin
      free = int'(POOL_SHARED_SIZE) - shared_claim();
      if (model_own_size(p) != 0) free += model_own_size(p) - m_used[model_own_pool(p)] - m_gr[p];
      admit[p] = free > model_can_grant(p);
    end
    return admit;
  endfunction

  // Directory decision table, one row of the protocol specification per branch. Holders
  // unknown: every cache is written back and invalidated, the row is the one for I, and a hit
  // way is rewritten with what that row leaves.
  function automatic dir_result_t decide_row(req_opcode_e op, agent_id_t req, dir_state_e st_in,
                                             agent_vec_t v_in, bit hu, output bit take_way,
                                             output bit proto_err);
    dir_result_t d;
    dir_state_e  st;
    agent_vec_t  v;
    agent_vec_t  req_bit;
    agent_vec_t  others;
    agent_id_t   owner;
    bit          cache_req;
    bit          known;
    d = '0;
    take_way = 1'b0;
    proto_err = 1'b0;
    known = 1'b0;
    cache_req = int'(req) < NUM_CACHE_AGENTS;
    st = hu ? DIR_I : st_in;
    v = hu ? '0 : v_in;
    req_bit = cache_req ? agent_vec_t'(1) << req : '0;
    others = v & ~req_bit;
    owner = '0;
    for (int i = 0; i < NUM_CACHE_AGENTS; i++) begin
      if (v[i]) begin
        owner = agent_id_t'(i);
      end
    end
    d.opcode = op;
    d.req_agent = req;
    d.next_state = st;
    d.next_vec = v;
    case (op)
      REQ_READ_SHARED, REQ_READ_UNIQUE: begin
        known = cache_req;
        proto_err = !cache_req || (st == DIR_E && v == req_bit);
        if (cache_req) begin
          take_way  = 1'b1;
          d.compack = 1'b1;
          if (st == DIR_E && v != req_bit) begin
            d.fwd = 1'b1;
            d.fwd_tgt = owner;
            if (op == REQ_READ_SHARED) begin
              d.fwd_opcode = SNP_FWD_SHARED;
              d.grant_state = GS_S;
              d.next_state = DIR_S;
              d.next_vec = v | req_bit;
            end else begin
              d.fwd_opcode = SNP_FWD_UNIQUE;
              d.grant_state = GS_E;
              d.next_state = DIR_E;
              d.next_vec = req_bit;
            end
          end else if (st == DIR_S && op == REQ_READ_SHARED) begin
            d.mem_data = 1'b1;
            d.data_rsp = 1'b1;
            d.grant_state = GS_S;
            d.next_vec = v | req_bit;
          end else if (st == DIR_S) begin
            d.mem_data = 1'b1;
            d.data_rsp = 1'b1;
            d.grant_state = GS_E;
            d.inv_vec = others;
            d.ack_cnt = ack_cnt_t'(popcount16(others));
            d.next_state = DIR_E;
            d.next_vec = req_bit;
          end else begin
            d.mem_data = 1'b1;
            d.data_rsp = 1'b1;
            d.grant_state = GS_E;
            d.next_state = DIR_E;
            d.next_vec = req_bit;
          end
        end
      end
      REQ_UPGRADE: begin
        known = cache_req;
        proto_err = !cache_req || (st == DIR_E && v == req_bit);
        d.rsp = 1'b1;
        if ((st == DIR_S && (v & req_bit) != '0) || (st == DIR_E && v == req_bit && cache_req)) begin
          take_way = 1'b1;
          d.rsp_opcode = RSP_UPG_ACK;
          d.grant_state = GS_E;
          d.compack = 1'b1;
          d.inv_vec = others;
          d.ack_cnt = ack_cnt_t'(popcount16(others));
          d.next_state = DIR_E;
          d.next_vec = req_bit;
        end else begin
          d.rsp_opcode = RSP_UPG_FAIL;
        end
      end
      REQ_VICTIM_CLEAN, REQ_VICTIM_DIRTY: begin
        known = cache_req;
        proto_err = !cache_req;
        d.rsp = 1'b1;
        d.rsp_opcode = RSP_VIC_ACK;
        if (st == DIR_E && v == req_bit && cache_req) begin
          take_way = 1'b1;
          if (op == REQ_VICTIM_DIRTY) begin
            d.pull = 1'b1;
            d.mem_write = 1'b1;
          end
          d.next_state = DIR_I;
          d.next_vec   = '0;
        end else if (st == DIR_S && (v & req_bit) != '0) begin
          take_way = 1'b1;
          d.next_vec = others;
          d.next_state = (others == '0) ? DIR_I : DIR_S;
        end
      end
      REQ_IO_READ: begin
        if (st == DIR_E) begin
          d.fwd = 1'b1;
          d.fwd_tgt = owner;
          d.fwd_opcode = SNP_FWD_ONCE;
          d.grant_state = GS_I;
        end else begin
          d.mem_data = 1'b1;
          d.data_rsp = 1'b1;
          d.grant_state = GS_I;
        end
      end
      // Every holder is written back and invalidated, and the pulled line goes to memory
      REQ_IO_WRITE, REQ_IO_WRITE_PARTIAL: begin
        known = 1'b1;
        take_way = (st != DIR_I);
        d.invwb_vec = v;
        d.pull = 1'b1;
        d.mem_write = 1'b1;
        d.rsp = 1'b1;
        d.rsp_opcode = RSP_COMP;
        d.next_state = DIR_I;
        d.next_vec = '0;
      end
      default: begin
      end
    endcase
    if (hu && known) begin
      d.holders_unknown = 1'b1;
      d.invwb_vec = '1;
      take_way = take_way || (st_in != DIR_I);
    end
    return d;
  endfunction

  // Directory pipeline model: the decision against the model directory, which it then updates
  function automatic dir_result_t decide(dir_lookup_t lk, bit hu);
    dir_result_t d;
    dir_state_e  st;
    agent_vec_t  v;
    bit          take_way;
    bit          proto_err;
    line_addr_t  line = lk.line_addr;
    st = dir_st.exists(line) ? dir_st[line] : DIR_I;
    v = dir_vec.exists(line) ? dir_vec[line] : '0;
    d = decide_row(lk.opcode, lk.req_agent, st, v, hu, take_way, proto_err);
    d.trk_id = lk.trk_id;
    d.req_txn = lk.req_txn;
    d.line_addr = line;
    d.hit = (st != DIR_I);
    d.set = sf_set_of(line);
    d.prev_state = st;
    d.prev_vec = v;
    dir_st[line] = d.next_state;
    dir_vec[line] = d.next_vec;
    return d;
  endfunction

  // Reset of every model
  task automatic model_reset();
    reqs.delete();
    for (int i = 0; i < N; i++) begin
      occupant[i] = null;
      cur_read[i] = null;
    end
    line_hist.delete();
    dir_st.delete();
    dir_vec.delete();
    agent_line_busy.delete();
    for (int a = 0; a < NUM_AGENTS; a++) begin
      agent_txn_next[a] = agent_txn_t'(urand(0, 255));
    end
    for (int p = 0; p < NUM_POOLS; p++) begin
      m_used[p] = 0;
    end
    for (int p = 0; p < NUM_RPOOLS; p++) begin
      m_gr[p] = 0;
      m_gs[p] = 0;
      wait_q[p].delete();
    end
    new_q.delete();
    granted_q.delete();
    dir_pipe_q.delete();
    prov_q.delete();
    snp_q.delete();
    ack_q.delete();
    beat_q.delete();
    sent_q.delete();
    held_q.delete();
    free_q.delete();
    mem_q.delete();
    late_done_q.delete();
    pending_head_q.delete();
    kill_plan_q.delete();
    evc_rel_q.delete();
    evc_free_id = -1;
    evc_free_next = -1;
    m_held = 0;
    m_held_pool.delete();
    held_exp_valid = 1'b0;
    held_exp = 0;
    evc_streak = 0;
    err_cyc_q.delete();
    err_src_q.delete();
    err_line_q.delete();
    room_exp_valid = 1'b0;
    prev_req_valid = 1'b0;
    prev_rd_blocked = 1'b0;
    prev_lk_blocked = 1'b0;
    sent_count = 0;
    seq_line = 0;
    progress_cyc = cyc;
    egr_streak = 0;
    egr_streak_max = 0;
    grant_rr = 0;
  endtask

  task automatic drive_idle();
    ing_trk_req_valid = 1'b0;
    ing_trk_req = '0;
    ing_trk_grant_valid = 1'b0;
    ing_trk_grant_rpool = RPOOL_VICTIM;
    ing_trk_retry_valid = 1'b0;
    ing_trk_retry_rpool = RPOOL_VICTIM;
    ing_trk_rsp_valid = 1'b0;
    ing_trk_rsp = '0;
    ing_datchk_id = '0;
    ing_datchk_src = '0;
    ing_dat_done_valid = 1'b0;
    ing_dat_done = '0;
    dir_trk_req_ready = 1'b0;
    dir_res_valid = 1'b0;
    dir_res = '0;
    dir_res_prov = 1'b0;
    dir_confirm_valid = 1'b0;
    dir_confirm_id = '0;
    snp_trk_done_valid = 1'b0;
    snp_trk_done = '0;
    mem_trk_rd_ready = 1'b0;
    mem_trk_wr_ready = 1'b0;
    mem_trk_rdata_valid = 1'b0;
    mem_trk_rdata = '0;
    mem_trk_rd_done_valid = 1'b0;
    mem_trk_rd_done_id = '0;
    mem_trk_wr_held_valid = 1'b0;
    mem_trk_wr_held_id = '0;
    mem_trk_wr_free_valid = 1'b0;
    mem_trk_wr_free_id = '0;
    evc_trk_kill_valid = 1'b0;
    evc_trk_kill_line = '0;
    dir_trk_evc_valid = 1'b0;
    dir_trk_evc = '0;
    evc_trk_rel_valid = 1'b0;
    evc_trk_rel_id = '0;
    egr_trk_dat_ready = 1'b0;
    egr_trk_dat_sent_valid = 1'b0;
    egr_trk_dat_sent_id = '0;
    egr_trk_rsp_ready = 1'b0;
    io_trk_ordered = 1'b0;
    io_trk_lookup_now = 1'b1;
    io_trk_lookup = '0;
    io_trk_turn = '0;
  endtask

  // I/O order stand-in: an ordered write may look up from the allocation or from a later cycle,
  // and once allowed it stays allowed. Every write has its memory-write turn.
  task automatic drive_io_gate();
    io_trk_ordered = k_io_gate;
    io_trk_lookup_now = 1'b1;
    io_trk_turn = k_io_gate ? '1 : '0;
    io_trk_lookup = '0;
    for (int i = 0; i < N; i++) begin
      req_c r = occupant[i];
      if (r != null && r.io_gated) begin
        if (r.io_open_cyc < 0 && chance(k_io_open_pct)) begin
          r.io_open_cyc = cyc;
        end
        io_trk_lookup[i] = (r.io_open_cyc >= 0);
      end
    end
    if (ing_trk_req_valid && k_io_gate && is_io_write(reqs[$].op)) begin
      reqs[$].io_gated = 1'b1;
      io_trk_lookup_now = chance(40);
      if (io_trk_lookup_now) begin
        reqs[$].io_open_cyc = cyc;
        n_io_open_alloc++;
      end else begin
        n_io_open_late++;
      end
    end
  endtask

  // New request from a random agent to a random line of the test
  task automatic make_request();
    req_c r = new;
    int w;
    int pick;
    int agent;
    line_addr_t line;
    for (int tries = 0; tries < 8; tries++) begin
      w = k_w_rs + k_w_ru + k_w_vic + k_w_upg + k_w_io + k_w_iow;
      pick = urand(0, w - 1);
      if (k_seq_lines) begin
        line = (line_addr_t'(k_line_base) + line_addr_t'(seq_line)) << SLICE_W;
      end else begin
        line = (line_addr_t'(k_line_base) + line_addr_t'(urand(0, k_lines - 1))) << SLICE_W;
      end
      if (pick < k_w_rs + k_w_ru + k_w_vic + k_w_upg) begin
        agent = urand(0, NUM_CACHE_AGENTS - 1);
      end else begin
        agent = urand(IO_AGENT_BASE, NUM_AGENTS - 1);
      end
      if (agent_line_busy.exists(agent) && agent_line_busy[agent].exists(line)) begin
        continue;
      end
      // Most victims and upgrades go to a line the directory says the agent holds
      if (pick >= k_w_rs + k_w_ru && pick < k_w_rs + k_w_ru + k_w_vic + k_w_upg && chance(70)) begin
        foreach (dir_vec[held]) begin
          if (dir_vec[held][agent] && !(agent_line_busy.exists(
                  agent
              ) && agent_line_busy[agent].exists(
                  held
              ))) begin
            line = held;
            break;
          end
        end
        if (agent_line_busy.exists(agent) && agent_line_busy[agent].exists(line)) begin
          continue;
        end
      end
      if (pick < k_w_rs) begin
        r.op = REQ_READ_SHARED;
        r.rpool = RPOOL_COH;
      end else if (pick < k_w_rs + k_w_ru) begin
        r.op = REQ_READ_UNIQUE;
        r.rpool = RPOOL_COH;
      end else if (pick < k_w_rs + k_w_ru + k_w_vic) begin
        r.op = chance(50) ? REQ_VICTIM_DIRTY : REQ_VICTIM_CLEAN;
        r.rpool = RPOOL_VICTIM;
      end else if (pick < k_w_rs + k_w_ru + k_w_vic + k_w_upg) begin
        r.op = REQ_UPGRADE;
        r.rpool = RPOOL_COH;
      end else if (pick < k_w_rs + k_w_ru + k_w_vic + k_w_upg + k_w_io) begin
        r.op = REQ_IO_READ;
        r.rpool = RPOOL_IO_READ;
      end else begin
        r.op = chance(50) ? REQ_IO_WRITE : REQ_IO_WRITE_PARTIAL;
        r.rpool = (agent == IO_AGENT_BASE) ? RPOOL_IO0 : RPOOL_IO1;
      end
      enqueue(r, agent, line);
      seq_line++;
      return;
    end
  endtask

  // Ingress model: admission by the admit flags, retry into a per-pool wait queue, credit grants
  // while a pool holds fewer than GRANT_CAP grants unspent, and granted requests back after
  // k_resend_min to k_resend_max cycles
  task automatic drive_ingress();
    req_c r;
    ev_c  e;
    ing_trk_req_valid   = 1'b0;
    ing_trk_grant_valid = 1'b0;
    ing_trk_retry_valid = 1'b0;

    // Grant to a waiting request of the next pool with room below its cap. A new request that may
    // be admitted takes every other turn, as in the ingress.
    admit_turn = !admit_turn;
    for (int k = 0; k < NUM_RPOOLS; k++) begin
      int p = (grant_rr + k) % NUM_RPOOLS;
      if (admit_turn && new_q.size() != 0 && trk_ing_admit[new_q[0].rpool]) break;
      if (wait_q[p].size() != 0 && trk_ing_room[p] && m_gr[p] + m_gs[p] < int'(GRANT_CAP)) begin
        ing_trk_grant_valid = 1'b1;
        ing_trk_grant_rpool = req_pool_e'(p);
        e = new;
        e.r = wait_q[p].pop_front();
        e.r.granted = 1'b1;
        e.due = cyc + urand(k_resend_min, k_resend_max);
        granted_q.push_back(e);
        grant_rr = p + 1;
        n_grants++;
        break;
      end
    end

    // Granted requests go first, then new ones
    e = pop_due(granted_q, cyc);
    if (e != null) begin
      r = e.r;
    end else if (new_q.size() != 0 && !ing_trk_grant_valid) begin
      r = new_q[0];
      if (!trk_ing_admit[r.rpool]) begin
        void'(new_q.pop_front());
        wait_q[r.rpool].push_back(r);
        ing_trk_retry_valid = 1'b1;
        ing_trk_retry_rpool = r.rpool;
        r = null;
      end else begin
        void'(new_q.pop_front());
      end
    end
    if (r != null) begin
      ing_trk_req_valid = 1'b1;
      ing_trk_req = '0;
      ing_trk_req.msg.opcode = r.op;
      ing_trk_req.msg.src = r.src;
      ing_trk_req.msg.txn = r.txn;
      ing_trk_req.msg.addr = {r.line, 6'(urand(0, 63))};
      ing_trk_req.msg.granted = r.granted;
      ing_trk_req.cls = (r.rpool == RPOOL_VICTIM) ? CLS_VICTIM
          : (r.rpool == RPOOL_COH) ? CLS_COH : CLS_IO;
      if (!r.granted && wait_q[r.rpool].size() != 0) begin
        n_admit_beside++;
        if (m_gr[r.rpool] + m_gs[r.rpool] == int'(GRANT_CAP)) n_admit_at_cap++;
      end
      ing_trk_req.rpool = r.rpool;
      r.acc_cyc = cyc;
      reqs.push_back(r);
      if (is_read(r.op) && chance(k_kill_plan_pct)) begin
        e = new;
        e.due = cyc + urand(0, 5);
        e.lk.line_addr = r.line;
        kill_plan_q.push_back(e);
      end
    end
  endtask

  // Line of a random entry that has every answer and waits for its completion pick
  function automatic bit answered_line(output line_addr_t line);
    req_c waiting[$];
    foreach (occupant[i]) begin
      req_c r = occupant[i];
      if (r != null && !r.evc && r.cmpl_cyc < 0 && answered_cyc(r) >= 0 && answered_cyc(r) <= cyc)
      begin
        waiting.push_back(r);
      end
    end
    if (waiting.size() == 0) begin
      return 1'b0;
    end
    line = waiting[urand(0, waiting.size() - 1)].line;
    return 1'b1;
  endfunction

  // Kill of a line whose committed, uncompleted entries all have every answer
  task automatic drive_kill();
    line_addr_t line;
    line_addr_t answered;
    bit ok;
    ev_c plan;
    evc_trk_kill_valid = 1'b0;
    plan = pop_due(kill_plan_q, cyc);
    if (plan != null) begin
      line = plan.lk.line_addr;
    end else if (k_kill_answered_pct > 0 && chance(k_kill_answered_pct) && answered_line(answered))
    begin
      line = answered;
    end else if (chance(k_kill_pct)) begin
      line = (line_addr_t'(k_line_base) + line_addr_t'(urand(0, k_lines - 1))) << SLICE_W;
    end else begin
      return;
    end
    ok = 1'b1;
    if (line_hist.exists(line)) begin
      foreach (line_hist[line][i]) begin
        req_c q = line_hist[line][i];
        if (q.res_cyc >= 0 && q.res_cyc < cyc && q.cmpl_cyc < 0
            && !(answered_cyc(q) >= 0 && answered_cyc(q) <= cyc)) begin
          ok = 1'b0;
        end
      end
    end
    if (ok) begin
      evc_trk_kill_valid = 1'b1;
      evc_trk_kill_line  = line;
    end
  endtask

  // Eviction engine model: D3 takes the held entry it is shown, the engine releases it later
  task automatic drive_evict();
    dir_trk_evc_valid = 1'b0;
    if (trk_dir_evc_held != '0 && sent_count < k_req_total && chance(k_evc_pct)) begin
      dir_trk_evc_valid = 1'b1;
      dir_trk_evc = '0;
      dir_trk_evc.trk_id = trk_dir_evc_id;
      dir_trk_evc.line_addr = (line_addr_t'(k_line_base) + line_addr_t'(urand(0, k_lines - 1))) <<
          SLICE_W;
      dir_trk_evc.state = DIR_E;
      dir_trk_evc.vec = agent_vec_t'(1) << urand(0, NUM_CACHE_AGENTS - 1);
    end
    evc_trk_rel_valid = pop_due_id(evc_rel_q, evc_trk_rel_id);
  endtask

  // Directory pipeline model: result three cycles after the lookup is taken
  task automatic drive_dir();
    ev_c e;
    ev_c f;
    dir_trk_req_ready = chance(k_dir_ready_pct);
    dir_res_valid = 1'b0;
    dir_res_prov = 1'b0;
    dir_confirm_valid = 1'b0;
    e = pop_due(dir_pipe_q, cyc);
    if (e != null) begin
      bit hu = (int'(e.lk.req_agent) < NUM_CACHE_AGENTS) && (e.lk.opcode != REQ_IO_READ)
          && ((k_hu_force >= 0) ? bit'(k_hu_force) : chance(
          k_hu_pct
      ));
      dir_res_valid = 1'b1;
      dir_res = decide(e.lk, hu);
      // MD: a read that finds I may be sent as a provisional install, then confirmed or
      // replaced by the same decision. Only a lookup whose speculative read is out and has not
      // returned installs provisionally.
      if (!hu && dir_res.prev_state == DIR_I && dir_res.mem_data
          && (e.lk.opcode inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_IO_READ})
          && cur_read[e.lk.trk_id] != null && cur_read[e.lk.trk_id].spec
          && cur_read[e.lk.trk_id].acc_cyc >= 0 && cur_read[e.lk.trk_id].data_cyc < 0
          && chance(
              k_prov_pct
          )) begin
        dir_res_prov = 1'b1;
        f = new;
        f.due = cyc + urand(3, 30);
        f.res = dir_res;
        f.confirm = chance(k_prov_confirm_pct);
        prov_q.push_back(f);
      end
    end

    // A replacement needs the result port, so it waits for a cycle without a result
    f = null;
    foreach (prov_q[i]) begin
      if (f == null && prov_q[i].due <= cyc && (prov_q[i].confirm || !dir_res_valid)) begin
        f = prov_q[i];
        prov_q.delete(i);
      end
    end
    if (f != null && f.confirm) begin
      dir_confirm_valid = 1'b1;
      dir_confirm_id = f.res.trk_id;
    end else if (f != null) begin
      dir_res_valid = 1'b1;
      dir_res = f.res;
    end
  endtask

  task automatic drive_snoop();
    ev_c e;
    snp_trk_done_valid = 1'b0;
    e = pop_due(snp_q, cyc);
    if (e != null) begin
      snp_trk_done_valid  = 1'b1;
      snp_trk_done.trk_id = trk_id_t'(e.r.id);
      snp_trk_done.dirty  = e.dirty;
    end
  endtask

  // Memory model: one read return and one write event of each kind per cycle
  task automatic drive_memory();
    mem_trk_rd_ready = chance(k_rd_ready_pct);
    mem_trk_wr_ready = chance(k_wr_ready_pct);
    mem_trk_rdata_valid = 1'b0;
    mem_trk_rd_done_valid = 1'b0;
    if (late_done_q.size() != 0 && late_done_q[0].due <= cyc) begin
      read_c rd = late_done_q.pop_front();
      mem_trk_rd_done_valid = 1'b1;
      mem_trk_rd_done_id = trk_id_t'(rd.id);
    end else begin
      for (int i = 0; i < mem_q.size(); i++) begin
        if (mem_q[i].due <= cyc) begin
          read_c rd = mem_q[i];
          mem_q.delete(i);
          if (!rd.dropped) begin
            mem_trk_rdata_valid = 1'b1;
            mem_trk_rdata.trk_id = trk_id_t'(rd.id);
            mem_trk_rdata.err = 1'b0;
          end
          if (!rd.dropped && chance(k_late_done_pct)) begin
            // RLAST can be seen a few cycles after the data lands, in return order
            rd.late_done = 1'b1;
            rd.due = cyc + urand(1, 4);
            if (late_done_q.size() != 0 && late_done_q[$].due > rd.due) begin
              rd.due = late_done_q[$].due;
            end
            late_done_q.push_back(rd);
          end else begin
            mem_trk_rd_done_valid = 1'b1;
            mem_trk_rd_done_id = trk_id_t'(rd.id);
          end
          break;
        end
      end
    end
    mem_trk_wr_held_valid = pop_due_id(held_q, mem_trk_wr_held_id);
    mem_trk_wr_free_valid = pop_due_id(free_q, mem_trk_wr_free_id);
  endtask

  task automatic drive_egress();
    egr_trk_dat_ready = !k_hold && chance(k_dat_ready_pct);
    egr_trk_rsp_ready = !k_hold && chance(k_rsp_ready_pct);
    egr_trk_dat_sent_valid = pop_due_id(sent_q, egr_trk_dat_sent_id);
  endtask

  // Expected state of one entry as an agent sees it at the start of this cycle
  function automatic bit entry_waits_ack(trk_id_t id, agent_id_t src);
    req_c r = occupant[id];
    return r != null && r.res_cyc >= 0 && r.res_cyc < cyc && r.res.compack && r.ack_cyc < 0
        && r.src == src;
  endfunction

  function automatic bit entry_pulls(trk_id_t id, agent_id_t src);
    req_c r = occupant[id];
    return r != null && r.pull_cyc >= 0 && r.pull_cyc < cyc && r.beats_done < BEATS && r.src == src;
  endfunction

  // Agents: CompAck, pulled data and stray messages
  task automatic drive_agents();
    ev_c e;
    ing_trk_rsp_valid = 1'b0;
    if (!k_hold) begin
      e = pop_due(ack_q, cyc);
    end else begin
      e = null;
    end
    if (e == null && chance(k_bad_ack_pct)) begin
      // A stray CompAck from an agent that the entry does not wait on
      e = new;
      e.src = agent_id_t'(urand(0, NUM_AGENTS - 1));
      e.txn = agent_txn_t'(urand(0, 255));
      e.opcode = chance(80) ? RSP_COMP_ACK : RSP_SNP_RESP;
      if (chance(50)) begin
        e.txn[AGENT_TXN_W-1:TRK_ID_W] = '0;
      end
      // A stray that happens to match a waiting entry comes from the wrong agent instead
      if (e.opcode == RSP_COMP_ACK && e.txn[AGENT_TXN_W-1:TRK_ID_W] == '0 && entry_waits_ack(
              e.txn[TRK_ID_W-1:0], e.src
          )) begin
        e.src = agent_id_t'((int'(e.src) + 1) % NUM_AGENTS);
      end
    end
    if (e != null) begin
      int id = int'(e.txn[TRK_ID_W-1:0]);
      bit good = e.opcode == RSP_COMP_ACK && e.txn[AGENT_TXN_W-1:TRK_ID_W] == '0 && entry_waits_ack(
          trk_id_t'(id), e.src
      );
      ing_trk_rsp_valid = 1'b1;
      ing_trk_rsp = '0;
      ing_trk_rsp.src = e.src;
      ing_trk_rsp.tgt = HOME_ID;
      ing_trk_rsp.opcode = e.opcode;
      ing_trk_rsp.txn = e.txn;
      if (e.good && !good) begin
        fail($sformatf("model sent a CompAck for entry %0d that does not wait on it", id));
      end
      if (good) begin
        occupant[id].ack_cyc = cyc;
      end else begin
        err_cyc_q.push_back(cyc + 1);
        err_src_q.push_back(e.src);
        err_line_q.push_back((occupant[id] != null) ? occupant[id].line : '0);
        n_bad_acks++;
      end
    end

    // Pulled data beats, each checked before it is written
    ing_dat_done_valid = 1'b0;
    e = pop_due(beat_q, cyc);
    if (e != null) begin
      ing_datchk_id = trk_id_t'(e.r.id);
      ing_datchk_src = e.r.src;
      ing_dat_done_valid = 1'b1;
      ing_dat_done = '0;
      ing_dat_done.trk_id = trk_id_t'(e.r.id);
      ing_dat_done.opcode = DAT_WR_DATA;
      ing_dat_done.src = e.r.src;
      ing_dat_done.beat = e.beat[0];
    end else begin
      ing_datchk_id  = trk_id_t'(urand(0, N - 1));
      ing_datchk_src = agent_id_t'(urand(0, NUM_AGENTS - 1));
      if (chance(50) && occupant[ing_datchk_id] != null) begin
        ing_datchk_src = occupant[ing_datchk_id].src;
      end
    end
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      drive_idle();
    end else begin
      if (sent_count < k_req_total && chance(k_req_pct)) begin
        make_request();
      end
      drive_dir();
      drive_ingress();
      drive_io_gate();
      drive_kill();
      drive_evict();
      drive_snoop();
      drive_memory();
      drive_egress();
      drive_agents();
    end
  end

  // Monitor
  task automatic on_lookup();
    req_c r = occupant[trk_dir_req.trk_id];
    ev_c  e;
    if (r == null) begin
      fail($sformatf("lookup for free entry %0d", trk_dir_req.trk_id));
      return;
    end
    check(
        r.op == trk_dir_req.opcode && r.src == trk_dir_req.req_agent
          && r.txn == trk_dir_req.req_txn && r.line == trk_dir_req.line_addr,
        $sformatf("lookup fields of entry %0d", r.id));
    check(r.lk_cyc < 0, $sformatf("second lookup for request %0d", r.idx));
    check(!r.io_gated || (r.io_open_cyc >= 0 && r.io_open_cyc < cyc),
          $sformatf("lookup of ordered I/O write %0d before its agent's order allowed it", r.idx));
    foreach (line_hist[r.line][i]) begin
      req_c q = line_hist[r.line][i];
      if (q == r) begin
        break;
      end
      check(chain_done(q, cyc - 1), $sformatf(
            "lookup of request %0d before earlier request %0d was answered", r.idx, q.idx));
    end
    r.lk_cyc = cyc;
    e = new;
    e.due = cyc + DIR_LATENCY;
    e.lk = trk_dir_req;
    dir_pipe_q.push_back(e);
  endtask

  task automatic mark_unwanted(req_c r, int when);
    foreach (r.reads[i]) begin
      read_c rd = r.reads[i];
      if (rd.done_cyc < 0 && rd.data_cyc < 0 && rd.unwanted_cyc < 0) begin
        rd.unwanted_cyc = when;
      end
    end
  endtask

  // A provisional result commits at its confirmation or at the entry's next result, and until
  // then the entry sends nothing
  task automatic on_prov();
    req_c r = occupant[dir_res.trk_id];
    if (r == null) begin
      fail("provisional result for free entry");
      return;
    end
    check(r.prov_cyc < 0 && r.res_cyc < 0, $sformatf(
          "second provisional result for request %0d", r.idx));
    r.prov_cyc = cyc;
    r.prov_res = dir_res;
    n_prov++;
  endtask

  task automatic on_confirm();
    req_c r = occupant[dir_confirm_id];
    if (r == null) begin
      fail("confirmation for free entry");
      return;
    end
    check(r.prov_cyc >= 0 && r.res_cyc < 0, $sformatf(
          "confirmation of request %0d without a provisional result", r.idx));
    n_confirm++;
    on_result(r.prov_res);
  endtask

  task automatic on_result(dir_result_t res);
    req_c r = occupant[res.trk_id];
    ev_c  e;
    if (r == null) begin
      fail("result for free entry");
      return;
    end
    check(r.res_cyc < 0, $sformatf("second commit of request %0d", r.idx));
    r.res_cyc = cyc;
    r.res = res;
    r.hu = res.holders_unknown;
    n_hu += int'(r.hu);
    if (!res.mem_data || res.holders_unknown) begin
      mark_unwanted(r, cyc);
    end
    if (res.fwd || res.invwb_vec != '0 || res.holders_unknown) begin
      e = new;
      e.r = r;
      e.due = cyc + urand(2, 12);
      e.dirty = (res.holders_unknown || (res.fwd && res.fwd_opcode == SNP_FWD_SHARED))
          && ((k_dirty_force >= 0) ? bit'(k_dirty_force) : chance(50));
      snp_q.push_back(e);
    end
    if (res.compack && res.fwd) begin
      schedule_ack(r, 3, 3 + k_ack_delay);
    end
  endtask

  task automatic on_read_accept();
    req_c  r = occupant[trk_mem_rd.trk_id];
    read_c rd = new;
    if (r == null) begin
      fail($sformatf("read for free entry %0d", trk_mem_rd.trk_id));
      return;
    end
    check(r.line == trk_mem_rd.line_addr && !trk_mem_rd.meta_only, "read line");
    check(cur_read[r.id] == null, $sformatf("second read in flight for entry %0d", r.id));
    if (trk_mem_rd.spec) begin
      check(r.head_known && r.head_alloc && is_read(r.op) && r.spec_reads == 0, $sformatf(
            "speculative read for request %0d that is not a new read head", r.idx));
      r.spec_reads++;
    end else begin
      bit need = r.res_cyc >= 0 && r.res_cyc <= cyc - 2 && r.res.mem_data
          && ((!r.hu && (r.killed || !r.head_alloc || !is_read(
          r.op
      ))) || (r.hu && r.snp_cyc >= 0 && r.snp_cyc <= cyc - 2 && !r.snp_dirty));
      check(need && r.plain_reads == 0, $sformatf(
            "post-commit read for request %0d that has usable data or needs none", r.idx));
      r.plain_reads++;
      n_plain_reads++;
    end
    rd.id = r.id;
    rd.line = trk_mem_rd.line_addr;
    rd.spec = trk_mem_rd.spec;
    rd.acc_cyc = cyc;
    rd.owner = r;
    rd.due = cyc + urand(k_mem_lat_min, k_mem_lat_max);
    if (rd.spec && (r.killed || (r.res_cyc >= 0 && (!r.res.mem_data || r.hu)))) begin
      rd.unwanted_cyc = cyc;
    end
    r.reads.push_back(rd);
    cur_read[r.id] = rd;
    mem_q.push_back(rd);
  endtask

  task automatic on_drop();
    read_c rd = cur_read[trk_mem_drop_id];
    if (rd == null) begin
      fail($sformatf("drop for entry %0d with no read in flight", trk_mem_drop_id));
      return;
    end
    check(rd.acc_cyc <= cyc - 2, "drop before the read was taken");
    check(rd.unwanted_cyc >= 0, $sformatf("drop of a wanted read of entry %0d", rd.id));
    check(rd.data_cyc < 0 || rd.data_cyc == cyc, "drop after the read data landed");
    check(!rd.dropped, "read dropped twice");
    if (rd.data_cyc < 0) begin
      rd.dropped = 1'b1;
    end
    n_drops++;
  endtask

  task automatic on_kill(line_addr_t line);
    if (!line_hist.exists(line)) begin
      return;
    end
    foreach (line_hist[line][i]) begin
      req_c q = line_hist[line][i];
      if (q.cmpl_cyc < 0 && (q.res_cyc < 0 || q.res_cyc >= cyc)) begin
        n_killed++;
        if (cur_read[q.id] != null && cur_read[q.id].owner == q) begin
          n_killed_spec++;
        end
        q.killed   = 1'b1;
        q.kill_cyc = cyc;
        mark_unwanted(q, cyc);
      end
    end
  endtask

  task automatic on_dat_req();
    req_c r = occupant[trk_egr_dat.slot];
    bit   usable = 1'b0;
    ev_c  e;
    if (r == null) begin
      fail("data response for a free entry");
      return;
    end
    check(r.res_cyc >= 0 && r.res.data_rsp && r.dat_cyc < 0, $sformatf(
          "data response for request %0d not due", r.idx));
    check(
        trk_egr_dat.tgt == r.src && trk_egr_dat.txn == r.txn
          && trk_egr_dat.opcode == DAT_COMP_DATA && trk_egr_dat.state == r.res.grant_state
          && trk_egr_dat.ack_cnt == r.res.ack_cnt,
        "data response fields");
    if (r.hu) begin
      check(r.snp_cyc >= 0 && r.snp_cyc <= cyc - 2, "data response before the snoop responses");
      if (r.snp_dirty) begin
        usable = 1'b1;
      end
    end
    foreach (r.reads[i]) begin
      read_c rd = r.reads[i];
      if (rd.data_cyc >= 0 && rd.data_cyc < cyc && !rd.dropped && rd.unwanted_cyc < 0) begin
        if (r.hu) begin
          usable |= !rd.spec && rd.acc_cyc > r.snp_cyc;
        end else if (r.killed) begin
          usable |= !rd.spec && rd.acc_cyc > r.res_cyc;
        end else begin
          usable = 1'b1;
        end
      end
    end
    check(usable, $sformatf("data response for request %0d without usable data", r.idx));
    r.dat_cyc = cyc;
    e = new;
    e.r = r;
    e.due = cyc + urand(2, 4);
    if (sent_q.size() != 0 && sent_q[$].due > e.due) begin
      e.due = sent_q[$].due;
    end
    sent_q.push_back(e);
  endtask

  task automatic on_rsp();
    req_c r = occupant[trk_egr_rsp.home_txn];
    ev_c  e;
    if (r == null || r.res_cyc < 0) begin
      fail($sformatf("response for entry %0d that owes none", trk_egr_rsp.home_txn));
      return;
    end
    check(trk_egr_rsp.src == HOME_ID && trk_egr_rsp.tgt == r.src && trk_egr_rsp.txn == r.txn,
          "response addressing");
    if (trk_egr_rsp.opcode == RSP_DATA_PULL) begin
      check(r.res.pull && r.pull_cyc < 0 && trk_egr_rsp.state == GS_I && trk_egr_rsp.ack_cnt == '0,
            $sformatf("DATA_PULL for request %0d", r.idx));
      r.pull_cyc = cyc;
      r.pull_msg = trk_egr_rsp;
      n_pulls++;
      // The agent sends both beats of WR_DATA after the pull
      begin
        int t = cyc + urand(1, 6);
        for (int b = 0; b < BEATS; b++) begin
          e = new;
          e.r = r;
          e.beat = b;
          e.due = t + b * urand(1, 3);
          beat_q.push_back(e);
        end
      end
      return;
    end
    check(
        r.res.rsp && r.rsp_cyc < 0 && trk_egr_rsp.opcode == r.res.rsp_opcode
          && trk_egr_rsp.state == r.res.grant_state && trk_egr_rsp.ack_cnt == r.res.ack_cnt,
        $sformatf("final response for request %0d", r.idx));
    if (r.res.pull) begin
      check(r.beats_done == BEATS && r.beat_cyc <= cyc - 2,
            "final response before the pulled data");
    end
    if (r.res.fwd || r.res.invwb_vec != '0 || r.hu) begin
      check(r.snp_cyc >= 0 && r.snp_cyc <= cyc - 2, "final response before the snoop answers");
    end
    if (r.res.mem_write || r.snp_dirty) begin
      check(r.held_cyc >= 0 && r.held_cyc <= cyc - 2, "final response before the write was held");
    end
    r.rsp_cyc   = cyc;
    r.final_msg = trk_egr_rsp;
    if (trk_egr_rsp.opcode == RSP_UPG_ACK) begin
      n_upgrades++;
    end else if (trk_egr_rsp.opcode == RSP_UPG_FAIL) begin
      n_upg_fail++;
    end

    // The requester answers UPG_ACK once it has it and its InvAcks
    if (r.res.compack) begin
      schedule_ack(r, 1, 1 + k_ack_delay);
    end
  endtask

  task automatic on_write();
    req_c r = occupant[trk_mem_wr.trk_id];
    ev_c  e;
    if (r == null) begin
      fail("write for a free entry");
      return;
    end
    check(
        r.wr_cyc < 0 && r.line == trk_mem_wr.line_addr && trk_mem_wr.be == '1
          && !trk_mem_wr.meta_valid && !trk_mem_wr.meta_only && trk_mem_wr.meta == '0,
        "write fields or second write");
    check(
        (r.res.mem_write && r.beats_done == BEATS && r.beat_cyc <= cyc - 2)
          || (r.snp_dirty && r.snp_cyc <= cyc - 2),
        $sformatf("write for request %0d before its data was in", r.idx));
    r.wr_cyc = cyc;
    n_writes++;
    e = new;
    e.r = r;
    e.due = cyc + urand(1, 8);
    held_q.push_back(e);
    e = new;
    e.r = r;
    e.due = cyc + urand(1, 12);
    free_q.push_back(e);
  endtask

  // First cycle in which a request waits for nothing but its completion pick, or -1 while an
  // answer is still missing. From then on a new request for its line starts a chain of its own.
  function automatic int answered_cyc(req_c r);
    int last;
    if (r.res_cyc < 0) begin
      return -1;
    end
    last = r.res_cyc;
    if (r.res.data_rsp) begin
      if (r.sent_cyc < 0) begin
        return -1;
      end
      last = (r.sent_cyc > last) ? r.sent_cyc : last;
    end
    if (r.res.compack) begin
      if (r.ack_cyc < 0) begin
        return -1;
      end
      last = (r.ack_cyc > last) ? r.ack_cyc : last;
    end
    if (r.res.fwd || r.res.invwb_vec != '0 || r.hu) begin
      if (r.snp_cyc < 0) begin
        return -1;
      end
      last = (r.snp_cyc > last) ? r.snp_cyc : last;
    end
    if (r.res.rsp && r.res.rsp_opcode != RSP_DATA_PULL) begin
      if (r.rsp_cyc < 0) begin
        return -1;
      end
      last = (r.rsp_cyc > last) ? r.rsp_cyc : last;
    end
    if (r.res.pull) begin
      if (r.beats_done != BEATS) begin
        return -1;
      end
      last = (r.beat_cyc > last) ? r.beat_cyc : last;
    end
    if (r.res.mem_write || r.snp_dirty) begin
      if (r.held_cyc < 0) begin
        return -1;
      end
      last = (r.held_cyc > last) ? r.held_cyc : last;
    end
    return last + 1;
  endfunction

  // Out of its line's chain by cycle c: completed, or answered and waiting for the pick
  function automatic bit chain_done(req_c q, int c);
    int answered = answered_cyc(q);
    return (q.cmpl_cyc >= 0 && q.cmpl_cyc <= c + 1) || (answered >= 0 && answered <= c);
  endfunction

  // Answered requests still waiting for the completion pick
  function automatic int completions_queued();
    int count = 0;
    foreach (occupant[i]) begin
      if (occupant[i] != null && !occupant[i].evc && occupant[i].cmpl_cyc < 0) begin
        int answered = answered_cyc(occupant[i]);
        count += int'(answered >= 0 && answered < cyc);
      end
    end
    return count;
  endfunction

  task automatic on_completion();
    req_c r = occupant[trk_dir_cmpl_id];
    int   p = cyc;
    if (r == null) begin
      fail("completion of a free entry");
      return;
    end
    check(r.cmpl_cyc < 0, $sformatf("request %0d completed twice", r.idx));
    check(r.res_cyc >= 0 && r.res_cyc <= p - 2, "completion before commit");
    if (r.res_cyc >= 0) begin
      if (r.res.data_rsp) begin
        check(r.sent_cyc >= 0 && r.sent_cyc <= p - 2, "completion before the data was sent");
      end
      if (r.res.compack) begin
        check(r.ack_cyc >= 0 && r.ack_cyc <= p - 2, "completion before CompAck");
      end
      if (r.res.fwd || r.res.invwb_vec != '0 || r.hu) begin
        check(r.snp_cyc >= 0 && r.snp_cyc <= p - 2, "completion before the snoop responses");
      end
      if (r.res.rsp) begin
        check(r.rsp_cyc >= 0 && r.rsp_cyc <= p - 2, "completion before the response went out");
      end
      if (r.res.pull) begin
        check(r.beats_done == BEATS && r.beat_cyc <= p - 2, "completion before the pulled data");
      end
      if (r.res.mem_write || r.snp_dirty) begin
        check(r.held_cyc >= 0 && r.held_cyc <= p - 2, "completion before the write was held");
      end
    end
    r.cmpl_cyc   = p;
    progress_cyc = cyc;
  endtask

  task automatic on_release(int id);
    req_c r = occupant[id];
    if (r == null) begin
      fail($sformatf("release of free entry %0d", id));
      return;
    end
    if (r.evc) begin
      check(r.evc_rel_cyc >= 0 && r.evc_rel_cyc < cyc, $sformatf(
            "release of eviction entry %0d before the eviction let it go", id));
    end else begin
      check(r.cmpl_cyc >= 0 && r.cmpl_cyc <= cyc, $sformatf(
            "release of request %0d before completion", r.idx));
    end
    foreach (r.reads[i]) begin
      check(r.reads[i].done_cyc >= 0 && r.reads[i].done_cyc < cyc, "release with a read in flight");
    end
    if (r.wr_cyc >= 0) begin
      check(r.free_cyc >= 0 && r.free_cyc < cyc, "release before the memory freed the slot");
    end
    r.rel_cyc = cyc;
    progress_cyc = cyc;
    occupant[id] = null;
    m_used[r.pool]--;
    if (!r.evc && agent_line_busy.exists(int'(r.src))) begin
      agent_line_busy[int'(r.src)].delete(r.line);
    end
  endtask

  // Charge of an allocation, own reserve first
  task automatic on_alloc();
    req_c r = reqs[$];
    int   id = int'(u_dut.free_id_q);
    int   rp = int'(ing_trk_req.rpool);
    check(occupant[id] == null, $sformatf("allocation into busy entry %0d", id));
    check(trk_dir_evc_held == '0 || trk_dir_evc_id != trk_id_t'(id), $sformatf(
          "allocation into entry %0d held for evictions", id));
    r.id = id;
    occupant[id] = r;
    if (r.granted) begin
      check(m_gr[rp] + m_gs[rp] > 0, "granted request without a grant");
      if (m_gr[rp] > 0) begin
        m_gr[rp]--;
        r.pool = pool_e'(model_own_pool(rp));
      end else begin
        m_gs[rp]--;
        r.pool = POOL_SHARED;
      end
    end else begin
      r.pool = model_own_room(rp) ? pool_e'(model_own_pool(rp)) : POOL_SHARED;
    end
    line_hist[r.line].push_back(r);
    pending_head_q.push_back(r);
  endtask

  // Head decision and the cycle-2 checks, one cycle after allocation
  task automatic on_head_check(req_c r);
    bit head = 1'b1;
    bit behind_answered = 1'b0;
    foreach (line_hist[r.line][i]) begin
      req_c q = line_hist[r.line][i];
      if (q == r) begin
        break;
      end
      if (!chain_done(q, r.acc_cyc)) begin
        head = 1'b0;
      end
      if (q.cmpl_cyc < 0 || q.cmpl_cyc > r.acc_cyc + 1) begin
        behind_answered = 1'b1;
      end
    end
    r.head_known = 1'b1;
    r.head_alloc = head;
    if (!head) begin
      n_chained++;
    end else if (behind_answered) begin
      n_answered_head++;
    end
    foreach (line_hist[r.line][i]) begin
      if (line_hist[r.line][i].cmpl_cyc == r.acc_cyc + 1) begin
        n_bypass++;
      end
    end
    if (k_check_spec_timing && is_read(r.op)) begin
      bit expect_read = head && !r.killed && !prev_rd_blocked;
      bit seen = trk_mem_rd_valid && trk_mem_rd.spec && int'(trk_mem_rd.trk_id) == r.id;
      check(seen == expect_read, $sformatf(
            "speculative read of request %0d in the cycle after allocation: %0b, expected %0b",
            r.idx,
            seen,
            expect_read
            ));
      if (seen) begin
        check(trk_mem_rd.line_addr == r.line, "speculative read line");
      end
    end
    if (k_check_lookup_timing && head && !prev_lk_blocked) begin
      check(trk_dir_req_valid && int'(trk_dir_req.trk_id) == r.id, $sformatf(
            "lookup of request %0d not in the cycle after allocation", r.idx));
    end
  endtask

  task automatic on_evict_take();
    int   id = int'(dir_trk_evc.trk_id);
    req_c r = new;
    ev_c  e = new;
    check(m_held > 0 && occupant[id] == null, $sformatf(
          "eviction took entry %0d, which is busy or not held", id));
    r.evc = 1'b1;
    r.id = id;
    r.idx = -1;
    r.line = dir_trk_evc.line_addr;
    r.acc_cyc = cyc;
    r.pool = (m_held_pool.size() != 0) ? m_held_pool.pop_front() : POOL_EVICT;
    occupant[id] = r;
    m_held--;
    e.r   = r;
    e.due = cyc + urand(k_evc_life_min, k_evc_life_max);
    evc_rel_q.push_back(e);
    n_evc++;
  endtask

  task automatic check_liveness();
    // Nothing completes while work is outstanding: end the test rather than run its budget out
    if (!hung && cyc - progress_cyc > HANG_CYCLES && (trk_ras_active != '0 || new_q.size() != 0)) begin
      hung = 1'b1;
      fail($sformatf("no completion for %0d cycles with work outstanding", HANG_CYCLES));
    end
    if (cyc % 64 == 0) begin
      foreach (reqs[i]) begin
        req_c r = reqs[i];
        if (r.rel_cyc < 0 && !r.late_reported && cyc - r.acc_cyc > 20 * LIVE_BOUND) begin
          r.late_reported = 1'b1;
          fail($sformatf(
               "request %0d (entry %0d) not released after %0d cycles", r.idx, r.id, 20 * LIVE_BOUND
               ));
        end
      end
    end
    for (int i = 0; i < N; i++) begin
      read_c rd = cur_read[i];
      if (rd != null && rd.unwanted_cyc >= 0 && !rd.dropped && rd.data_cyc < 0
          && rd.acc_cyc >= 0) begin
        int from = (rd.unwanted_cyc > rd.acc_cyc) ? rd.unwanted_cyc : rd.acc_cyc;
        if (cyc == from + DROP_DEADLINE + 1) begin
          fail($sformatf("unwanted read of entry %0d not dropped in time", rd.id));
        end
      end
    end
  endtask

  task automatic monitor();
    int occupied;
    int free_now;
    int held_left;
    bit refill;
    pool_e refill_pool;

    // Combinational answer first, against the state at the start of the cycle
    check(trk_ing_datchk_ok == entry_pulls(ing_datchk_id, ing_datchk_src), $sformatf(
          "pulled data check for entry %0d from agent %0d", ing_datchk_id, ing_datchk_src));

    // Entries held for evictions: one refill per cycle up to two, from a free entry, charged to
    // the eviction reserve first and then to the shared pool while it keeps room for an
    // allocation and a grant in the same cycle
    if (held_exp_valid) begin
      check(int'(trk_dir_evc_held) == held_exp, $sformatf(
            "%0d entries held for evictions, model %0d", trk_dir_evc_held, held_exp));
    end
    occupied = 0;
    for (int i = 0; i < N; i++) begin
      occupied += int'(occupant[i] != null);
    end
    held_left = m_held - int'(dir_trk_evc_valid);
    free_now = N - occupied - m_held;
    refill = held_left < int'(EVC_HELD) && free_now > 0 && (m_used[POOL_EVICT] < int'(RSV_EVICT)
        || shared_claim() + 2 < int'(POOL_SHARED_SIZE));
    refill_pool = (m_used[POOL_EVICT] < int'(RSV_EVICT)) ? POOL_EVICT : POOL_SHARED;

    // Room against the pool model
    if (room_exp_valid) begin
      check(trk_ing_room == room_exp, $sformatf("room %b, model %b", trk_ing_room, room_exp));
      check(trk_ing_admit == admit_exp, $sformatf("admit %b, model %b", trk_ing_admit, admit_exp));
    end

    // Protocol errors
    if (err_cyc_q.size() != 0 && err_cyc_q[0] == cyc) begin
      void'(err_cyc_q.pop_front());
      check(
          trk_ras_err.hit == (NUM_ERR_CLS'(1) << ERR_PROTO)
            && trk_ras_err.agent == err_src_q.pop_front()
            && trk_ras_err.line_addr == err_line_q.pop_front(),
          "protocol error not logged");
    end else begin
      check(trk_ras_err.hit == '0, "unexpected error event");
    end

    check(trk_perf == '0, "no events of its own, the ingress and memory interface count them");

    // Completion before anything that depends on it
    if (trk_dir_cmpl_valid) begin
      on_completion();
    end

    // Allocation and head decision
    if (ing_trk_req_valid) begin
      on_alloc();
    end
    while (pending_head_q.size() != 0 && pending_head_q[0].acc_cyc <= cyc - 1) begin
      on_head_check(pending_head_q.pop_front());
    end
    if (evc_trk_kill_valid) begin
      on_kill(evc_trk_kill_line);
      for (int i = 0; i < N; i++) begin
        if (u_dut.ent_valid[i] && u_dut.cand_cmpl[i] && u_dut.ent_line[i] == evc_trk_kill_line) begin
          n_kill_answered++;
          break;
        end
      end
    end

    // Eviction entries, after the allocation so a shared entry shows up as busy
    if (dir_trk_evc_valid) begin
      on_evict_take();
    end
    evc_free_id   = evc_free_next;
    evc_free_next = -1;
    if (evc_trk_rel_valid) begin
      req_c r = occupant[evc_trk_rel_id];
      check(r != null && r.evc && r.evc_rel_cyc < 0, $sformatf(
            "eviction release of entry %0d that is not an eviction entry", evc_trk_rel_id));
      if (r != null) begin
        r.evc_rel_cyc = cyc;
        evc_free_next = int'(evc_trk_rel_id);
      end
    end

    // Directory
    if (trk_dir_req_valid && dir_trk_req_ready) begin
      on_lookup();
    end
    if (dir_confirm_valid) begin
      on_confirm();
    end
    if (dir_res_valid && dir_res_prov) begin
      on_prov();
    end else if (dir_res_valid) begin
      on_result(dir_res);
    end

    // Memory
    if (mem_trk_rdata_valid) begin
      read_c rd = cur_read[mem_trk_rdata.trk_id];
      if (rd != null) begin
        rd.data_cyc = cyc;
      end
    end
    if (trk_mem_drop_valid) begin
      on_drop();
    end
    if (mem_trk_rd_done_valid) begin
      read_c rd = cur_read[mem_trk_rd_done_id];
      if (rd != null) begin
        rd.done_cyc = cyc;
        cur_read[mem_trk_rd_done_id] = null;
      end
    end
    if (trk_mem_rd_valid && mem_trk_rd_ready) begin
      on_read_accept();
    end
    if (trk_mem_wr_valid && mem_trk_wr_ready) begin
      on_write();
    end
    if (mem_trk_wr_held_valid && occupant[mem_trk_wr_held_id] != null) begin
      occupant[mem_trk_wr_held_id].held_cyc = cyc;
    end
    if (mem_trk_wr_free_valid && occupant[mem_trk_wr_free_id] != null) begin
      occupant[mem_trk_wr_free_id].free_cyc = cyc;
    end

    // Snoop engine and agents
    if (snp_trk_done_valid && occupant[snp_trk_done.trk_id] != null) begin
      req_c r = occupant[snp_trk_done.trk_id];
      r.snp_cyc   = cyc;
      r.snp_dirty = snp_trk_done.dirty;
    end
    if (ing_dat_done_valid && occupant[ing_dat_done.trk_id] != null) begin
      req_c r = occupant[ing_dat_done.trk_id];
      r.beats_done++;
      r.beat_cyc = cyc;
    end

    // Egress
    if (trk_egr_dat_valid && egr_trk_dat_ready) begin
      on_dat_req();
      egr_streak++;
      if (egr_streak > egr_streak_max) begin
        egr_streak_max = egr_streak;
      end
    end else begin
      egr_streak = 0;
    end
    if (egr_trk_dat_sent_valid && occupant[egr_trk_dat_sent_id] != null) begin
      req_c r = occupant[egr_trk_dat_sent_id];
      r.sent_cyc = cyc;
      if (r.res.compack) begin
        schedule_ack(r, 1, 1 + k_ack_delay);
      end
    end
    // The I/O order counts a write done as its COMP leaves, whatever the completion pick does
    begin
      req_c r = null;
      if (trk_egr_rsp_valid && egr_trk_rsp_ready) begin
        r = occupant[trk_egr_rsp.home_txn];
        if (r != null && !(is_io_write(r.op) && r.pull_cyc >= 0)) begin
          r = null;
        end
      end
      check(trk_io_done_valid == (r != null) && (r == null || trk_io_done_id == trk_id_t'(r.id)),
            $sformatf("I/O write done %0d for entry %0d, expected %0d", trk_io_done_valid,
                      trk_io_done_id, r != null));
      if (r != null) begin
        n_io_done++;
        n_io_done_early += int'(completions_queued() > 0);
      end
    end
    if (trk_egr_rsp_valid && egr_trk_rsp_ready) begin
      on_rsp();
    end

    if (dir_trk_evc_valid) begin
      evc_streak++;
      if (evc_streak > n_evc_streak) begin
        n_evc_streak = evc_streak;
      end
    end else begin
      evc_streak = 0;
    end

    // Releases, then the pool model for the next cycle. An eviction entry is freed in the cycle
    // after the engine lets it go, beside any request release.
    if (u_dut.rel_valid) begin
      on_release(int'(u_dut.rel_id));
    end
    if (evc_free_id >= 0) begin
      on_release(evc_free_id);
      n_rel_pair += int'(u_dut.rel_valid);
    end
    if (ing_trk_req_valid) begin
      m_used[reqs[$].pool]++;
    end
    if (ing_trk_grant_valid) begin
      int rp = int'(ing_trk_grant_rpool);
      if (model_own_room(rp)) begin
        m_gr[rp]++;
      end else begin
        m_gs[rp]++;
      end
    end
    if (refill) begin
      m_used[refill_pool]++;
      m_held_pool.push_back(refill_pool);
      m_held++;
    end
    held_exp = m_held;
    held_exp_valid = 1'b1;
    room_exp = model_room();
    admit_exp = model_admit();
    room_exp_valid = 1'b1;

    check_liveness();

    prev_req_valid  = ing_trk_req_valid;
    prev_rd_blocked = trk_mem_rd_valid && !mem_trk_rd_ready;
    prev_lk_blocked = trk_dir_req_valid && !dir_trk_req_ready;
  endtask

  // The monitor updates the models in program order within the edge
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (rst_n) begin
      monitor();
      cyc++;
    end
  end
  /* verilator lint_on BLKSEQ */

  // A second tracker pool on its own, driven by a random ingress that keeps to the admission rules
  // and held near full, so that admit changes on the steps a retry, a spent or cancelled grant and
  // a release make together. Its reference keeps entries in use, claims and grants owed, and the
  // pool's room, admit, charges and claims are compared with it in every cycle.
  bit                    ps_active;
  logic                  ps_alloc_valid;
  req_pool_e             ps_alloc_rpool;
  logic                  ps_alloc_granted;
  pool_e                 ps_alloc_pool;
  logic                  ps_grant_valid;
  req_pool_e             ps_grant_rpool;
  logic                  ps_cancel_valid;
  req_pool_e             ps_cancel_rpool;
  logic                  ps_retry_valid;
  req_pool_e             ps_retry_rpool;
  logic                  ps_rel_valid;
  pool_e                 ps_rel_pool;
  logic [NUM_RPOOLS-1:0] ps_room;
  logic [NUM_RPOOLS-1:0] ps_admit;
  logic [ TRK_CNT_W-1:0] ps_used     [ NUM_POOLS];
  logic [ TRK_CNT_W-1:0] ps_grant_rsv[NUM_RPOOLS];
  logic [ TRK_CNT_W-1:0] ps_grant_shr[NUM_RPOOLS];

  wf_trk_pool u_pool_alone (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (ps_alloc_valid),
      .alloc_rpool  (ps_alloc_rpool),
      .alloc_granted(ps_alloc_granted),
      .alloc_pool   (ps_alloc_pool),
      .grant_valid  (ps_grant_valid),
      .grant_rpool  (ps_grant_rpool),
      .cancel_valid (ps_cancel_valid),
      .cancel_rpool (ps_cancel_rpool),
      .retry_valid  (ps_retry_valid),
      .retry_rpool  (ps_retry_rpool),
      .rel_valid    (ps_rel_valid),
      .rel_pool     (ps_rel_pool),
      .evc_rel_valid(1'b0),
      .evc_rel_pool (POOL_EVICT),
      .hold_want    (1'b0),
      .hold_take    (),
      .hold_pool    (),
      .room         (ps_room),
      .admit        (ps_admit),
      .used         (ps_used),
      .grant_rsv    (ps_grant_rsv),
      .grant_shr    (ps_grant_shr)
  );

  int ps_m_used[NUM_POOLS];
  int ps_m_own[NUM_RPOOLS];
  int ps_m_shr[NUM_RPOOLS];
  int ps_m_owed[NUM_RPOOLS];
  int ps_rel_pct;
  int ps_steps[4];

  function automatic int ps_own_free(int rp);
    if (model_own_size(rp) == 0) return 0;
    return model_own_size(rp) - ps_m_used[model_own_pool(rp)] - ps_m_own[rp];
  endfunction

  function automatic int ps_usable(int rp);
    int taken = ps_m_used[POOL_SHARED];
    for (int p = 0; p < NUM_RPOOLS; p++) taken += ps_m_shr[p];
    return ps_own_free(rp) + int'(POOL_SHARED_SIZE) - taken;
  endfunction

  function automatic int ps_can_grant(int rp);
    int left = int'(GRANT_CAP) - ps_m_own[rp] - ps_m_shr[rp];
    if (left < 0) left = 0;
    return (ps_m_owed[rp] < left) ? ps_m_owed[rp] : left;
  endfunction

  // Ingress and release events for the next cycle, from the registered outputs and the reference
  always @(negedge clk) begin
    ps_alloc_valid = 1'b0;
    ps_alloc_granted = 1'b0;
    ps_grant_valid = 1'b0;
    ps_cancel_valid = 1'b0;
    ps_retry_valid = 1'b0;
    ps_rel_valid = 1'b0;
    if (ps_active && rst_n) begin
      int rp;
      int q;
      rp = urand(0, NUM_RPOOLS - 1);
      q = urand(0, NUM_RPOOLS - 1);

      // One new claim at most: a new request on admit, or a grant on room below the cap
      if (ps_admit[rp] && chance(60)) begin
        ps_alloc_valid = 1'b1;
        ps_alloc_rpool = req_pool_e'(rp);
      end else if (ps_room[q] && ps_m_owed[q] > 0 && ps_m_own[q] + ps_m_shr[q] < int'(GRANT_CAP) &&
                   chance(50)) begin
        ps_grant_valid = 1'b1;
        ps_grant_rpool = req_pool_e'(q);
      end

      // A granted request or a cancel on a claim, where no new request was taken
      q = urand(0, NUM_RPOOLS - 1);
      if (!ps_alloc_valid && ps_m_own[q] + ps_m_shr[q] > 0 && chance(30)) begin
        if (chance(75)) begin
          ps_alloc_valid = 1'b1;
          ps_alloc_granted = 1'b1;
          ps_alloc_rpool = req_pool_e'(q);
        end else begin
          ps_cancel_valid = 1'b1;
          ps_cancel_rpool = req_pool_e'(q);
        end
      end

      // A retry without admit, never beside a new request. Few grants are owed, so that a pool
      // often owes about what its cap leaves.
      q = urand(0, NUM_RPOOLS - 1);
      if (!(ps_alloc_valid && !ps_alloc_granted) && !ps_admit[q] &&
          ps_m_owed[q] < urand(1, int'(GRANT_CAP) + 2) && chance(40)) begin
        ps_retry_valid = 1'b1;
        ps_retry_rpool = req_pool_e'(q);
      end

      // A release of a request entry
      if (chance(ps_rel_pct)) begin
        pool_e pick;
        pick = pool_e'(urand(0, 3));
        if (ps_m_used[pick] > 0) begin
          ps_rel_valid = 1'b1;
          ps_rel_pool  = pick;
        end
      end
    end
  end

  // Compare, then update the reference: release, allocation, cancel, retry, grant
  always @(posedge clk) begin
    if (!rst_n) begin
      ps_m_used = '{default: 0};
      ps_m_own  = '{default: 0};
      ps_m_shr  = '{default: 0};
      ps_m_owed = '{default: 0};
    end else if (ps_active) begin
      int rp;
      pool_e charge;
      for (int p = 0; p < NUM_RPOOLS; p++) begin
        check(ps_room[p] == (ps_usable(p) > 0) && ps_admit[p] == (ps_usable(p) > ps_can_grant(p)),
              $sformatf("pool %0d room %0d admit %0d, model %0d usable, %0d owed, %0d unspent", p,
                        ps_room[p], ps_admit[p], ps_usable(p), ps_m_owed[p],
                        ps_m_own[p] + ps_m_shr[p]));
        check(int'(ps_grant_rsv[p]) == ps_m_own[p] && int'(ps_grant_shr[p]) == ps_m_shr[p],
              $sformatf("pool %0d claims", p));
      end
      for (int p = 0; p < NUM_POOLS; p++) begin
        check(int'(ps_used[p]) == ps_m_used[p], $sformatf("pool %0d in use", p));
      end

      // Steps seen with a pool owing exactly what its cap leaves: a retry, a spend, both
      if (ps_retry_valid || ps_alloc_granted || ps_cancel_valid) begin
        for (int p = 0; p < NUM_RPOOLS; p++) begin
          bit r;
          bit sp;
          r = ps_retry_valid && ps_retry_rpool == req_pool_e'(p);
          sp = (ps_alloc_valid && ps_alloc_granted && ps_alloc_rpool == req_pool_e'(p)) ||
              (ps_cancel_valid && ps_cancel_rpool == req_pool_e'(p));
          if ((r || sp) && ps_m_owed[p] == int'(GRANT_CAP) - ps_m_own[p] - ps_m_shr[p]) begin
            ps_steps[{r, sp}]++;
          end
        end
      end

      // The charge comes from the counts at the start of the cycle
      charge = POOL_SHARED;
      if (ps_alloc_valid) begin
        rp = int'(ps_alloc_rpool);
        if (ps_alloc_granted) begin
          charge = (ps_m_own[rp] > 0) ? pool_e'(model_own_pool(rp)) : POOL_SHARED;
        end else begin
          charge = (ps_own_free(rp) > 0) ? pool_e'(model_own_pool(rp)) : POOL_SHARED;
        end
        check(ps_alloc_pool == charge, $sformatf("request of pool %0d charged to %0d, model %0d",
                                                 rp, ps_alloc_pool, charge));
      end
      if (ps_rel_valid) ps_m_used[ps_rel_pool]--;
      if (ps_alloc_valid) begin
        rp = int'(ps_alloc_rpool);
        if (ps_alloc_granted) begin
          if (ps_m_own[rp] > 0) ps_m_own[rp]--;
          else ps_m_shr[rp]--;
        end
        ps_m_used[charge]++;
      end
      if (ps_cancel_valid) begin
        rp = int'(ps_cancel_rpool);
        if (ps_m_own[rp] > 0) ps_m_own[rp]--;
        else ps_m_shr[rp]--;
      end
      if (ps_retry_valid) ps_m_owed[ps_retry_rpool]++;
      if (ps_grant_valid) begin
        rp = int'(ps_grant_rpool);
        if (model_own_size(rp) != 0 &&
            ps_m_used[model_own_pool(rp)] + ps_m_own[rp] < model_own_size(rp)) begin
          ps_m_own[rp]++;
        end else begin
          ps_m_shr[rp]++;
        end
        ps_m_owed[rp]--;
      end
    end
  end

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Test control
  task automatic defaults();
    k_req_pct = 50;
    k_req_total = 400;
    k_lines = 16;
    k_line_base = 'h1000;
    k_w_rs = 40;
    k_w_ru = 40;
    k_w_vic = 10;
    k_w_upg = 0;
    k_w_io = 10;
    k_w_iow = 0;
    k_io_gate = 1'b0;
    k_io_open_pct = 5;
    k_dir_ready_pct = 80;
    k_rd_ready_pct = 80;
    k_wr_ready_pct = 70;
    k_dat_ready_pct = 80;
    k_rsp_ready_pct = 80;
    k_mem_lat_min = 4;
    k_mem_lat_max = 40;
    k_late_done_pct = 20;
    k_hu_pct = 0;
    k_hu_force = -1;
    k_dirty_force = -1;
    k_evc_pct = 0;
    k_evc_life_min = 5;
    k_evc_life_max = 60;
    k_kill_pct = 0;
    k_kill_plan_pct = 0;
    k_kill_answered_pct = 0;
    k_bad_ack_pct = 0;
    k_ack_delay = 8;
    k_resend_min = 1;
    k_resend_max = 4;
    k_prov_pct = 0;
    k_prov_confirm_pct = 50;
    k_seq_lines = 1'b0;
    k_hold = 1'b0;
    k_check_spec_timing = 1'b0;
    k_check_lookup_timing = 1'b0;
  endtask

  // Knob sets shared by several tests
  // Ready and answer delays everywhere, with kills, holders unknown and bad CompAcks
  task automatic knobs_backpressure();
    k_dir_ready_pct = 60;
    k_rd_ready_pct = 50;
    k_wr_ready_pct = 50;
    k_dat_ready_pct = 50;
    k_rsp_ready_pct = 50;
    k_hu_pct = 10;
    k_kill_pct = 5;
    k_bad_ack_pct = 3;
    k_ack_delay = 20;
  endtask

  // A stream of new lines held open until every pool is full
  task automatic knobs_fill_slice();
    k_seq_lines = 1'b1;
    k_req_total = 220;
    k_req_pct = 100;
    k_w_rs = 60;
    k_w_ru = 0;
    k_w_vic = 20;
    k_w_io = 20;
    k_hold = 1'b1;
  endtask

  // Caching reads only, with the directory and memory read ports always ready
  task automatic knobs_reads_only();
    k_w_rs = 50;
    k_w_ru = 50;
    k_w_vic = 0;
    k_w_io = 0;
    k_rd_ready_pct = 100;
    k_dir_ready_pct = 100;
  endtask

  // Every port ready but the response port, with short memory latency and quick CompAcks, so
  // answers bunch up while the completion pick takes one entry per cycle
  task automatic knobs_answer_burst();
    k_req_total = 800;
    k_req_pct = 100;
    k_w_rs = 40;
    k_w_ru = 30;
    k_w_vic = 30;
    k_w_io = 0;
    k_dir_ready_pct = 100;
    k_rd_ready_pct = 100;
    k_wr_ready_pct = 100;
    k_dat_ready_pct = 100;
    k_rsp_ready_pct = 70;
    k_mem_lat_min = 4;
    k_mem_lat_max = 12;
    k_ack_delay = 10;
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    drive_idle();
    model_reset();
    repeat (cycles) @(negedge clk);
    check(
        !trk_dir_req_valid && !trk_mem_rd_valid && !trk_mem_drop_valid && !trk_mem_wr_valid
          && !trk_egr_dat_valid && !trk_egr_rsp_valid && !trk_dir_cmpl_valid
          && trk_ras_active == '0,
        "outputs idle in reset");
    // Release after the drivers have run, so the first edge out of reset sees idle inputs
    #1;
    rst_n = 1'b1;
  endtask

  // Test code runs just after the rising edge, clear of the monitor and the drivers
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // Runs until every request is released, or fails after the budget
  task automatic wait_idle(int budget);
    int start = cyc;
    while (cyc - start < budget && !hung) begin
      step();
      if (sent_count >= k_req_total && new_q.size() == 0 && granted_q.size() == 0
          && wait_q[0].size() == 0 && wait_q[1].size() == 0 && wait_q[2].size() == 0
          && wait_q[3].size() == 0 && wait_q[4].size() == 0 && trk_ras_active == '0 && reqs.size() == sent_count) begin
        break;
      end
    end
    repeat (4) step();
    check(trk_ras_active == '0, $sformatf("%0d entries still active at the end", trk_ras_active));
    check(reqs.size() == sent_count, "requests left in the ingress model");
    foreach (reqs[i]) begin
      check(reqs[i].cmpl_cyc >= 0 && reqs[i].rel_cyc >= 0, $sformatf(
            "request %0d (%s from %0d, entry %0d) not completed and released: accepted %0d, lookup %0d, commit %0d, data %0d, sent %0d, ack %0d, snoop %0d, completed %0d",
            reqs[i].idx,
            reqs[i].op.name(),
            reqs[i].src,
            reqs[i].id,
            reqs[i].acc_cyc,
            reqs[i].lk_cyc,
            reqs[i].res_cyc,
            reqs[i].dat_cyc,
            reqs[i].sent_cyc,
            reqs[i].ack_cyc,
            reqs[i].snp_cyc,
            reqs[i].cmpl_cyc
            ));
    end
    check(trk_ing_room == '1, "room after the slice drained");
  endtask

  // Traffic over 16 lines, then twice as many each further round, from a reset each time
  task automatic line_rounds(int rounds);
    for (int round = 0; round < rounds; round++) begin
      k_lines = 16 << round;
      apply_reset(3);
      wait_idle(100000);
    end
  endtask

  task automatic start_test(string name);
    test_name = name;
    errors = 0;
    hung = 1'b0;
    n_chained = 0;
    n_answered_head = 0;
    n_killed = 0;
    n_killed_spec = 0;
    n_kill_answered = 0;
    n_drops = 0;
    n_plain_reads = 0;
    n_writes = 0;
    n_pulls = 0;
    n_bad_acks = 0;
    n_grants = 0;
    n_admit_beside = 0;
    n_admit_at_cap = 0;
    n_hu = 0;
    n_prov = 0;
    n_confirm = 0;
    n_bypass = 0;
    n_upgrades = 0;
    n_upg_fail = 0;
    n_evc = 0;
    n_evc_streak = 0;
    n_rel_pair = 0;
    n_io_done = 0;
    n_io_done_early = 0;
    n_io_open_alloc = 0;
    n_io_open_late = 0;
    defaults();
  endtask

  task automatic end_test();
    if (errors == 0 && checks > 0) begin
      tests_passed++;
      $display("PASS %s", test_name);
      $display(
          "  requests %0d, chained %0d, heads behind answered entries %0d, same-cycle completions %0d, killed %0d (with a read %0d), drops %0d, post-commit reads %0d, writes %0d, pulls %0d, stray CompAcks %0d, grants %0d (admissions beside them %0d, at the cap %0d), holders unknown %0d, upgrades won %0d lost %0d, evictions %0d (longest run %0d)",
          reqs.size(), n_chained, n_answered_head, n_bypass, n_killed, n_killed_spec, n_drops,
          n_plain_reads, n_writes, n_pulls, n_bad_acks, n_grants, n_admit_beside, n_admit_at_cap, n_hu, n_upgrades, n_upg_fail,
          n_evc, n_evc_streak);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d errors)", test_name, errors);
    end
    $fflush();
  endtask

  // Reads to distinct lines with no backpressure: read and lookup in the cycle after allocation
  task automatic t_spec_timing();
    start_test("spec_timing");
    k_seq_lines = 1'b1;
    k_req_total = 300;
    k_req_pct = 70;
    k_w_vic = 0;
    k_rd_ready_pct = 100;
    k_dir_ready_pct = 100;
    k_check_spec_timing = 1'b1;
    k_check_lookup_timing = 1'b1;
    apply_reset(3);
    wait_idle(20000);
    end_test();
  endtask

  // Few lines and many agents: long chains, forwards, dirty writebacks and victims
  task automatic t_chains();
    start_test("chains");
    k_lines = 3;
    k_req_total = 600;
    k_req_pct = 60;
    apply_reset(3);
    wait_idle(100000);
    end_test();
  endtask

  // Answers bunch up on several ports while the completion pick takes one entry per cycle. A
  // request behind an entry that has every answer starts a new chain without waiting for the pick.
  task automatic t_answered_heads();
    start_test("answered_heads");
    knobs_answer_burst();
    line_rounds(3);
    check(n_answered_head > 0, "no request started a chain behind an answered entry");
    end_test();
  endtask

  // A request in the cycle its predecessor completes starts a new chain
  task automatic t_bypass();
    start_test("completion_bypass");
    k_req_total = 0;
    k_req_pct = 0;
    k_rd_ready_pct = 100;
    k_dir_ready_pct = 100;
    k_dat_ready_pct = 100;
    k_mem_lat_min = 3;
    k_mem_lat_max = 3;
    k_late_done_pct = 0;
    k_ack_delay = 50;
    k_check_spec_timing = 1'b1;
    apply_reset(3);
    for (int offset = -3; offset <= 3; offset++) begin
      req_c first = new;
      req_c second = new;
      ev_c  ack = new;
      int   ack_at;
      int   target;
      int   line_index = 64 + offset;
      // First read, from memory, held on its CompAck
      k_req_total += 2;
      first.op = REQ_READ_UNIQUE;
      first.rpool = RPOOL_COH;
      first.src = 5'd3;
      first.txn = agent_txn_next[3]++;
      first.line = (line_addr_t'(k_line_base) + line_addr_t'(line_index)) << SLICE_W;
      first.idx = next_idx++;
      new_q.push_back(first);
      sent_count++;
      while (first.sent_cyc < 0 && !hung) begin
        step();
      end
      ack_q.delete();

      // The CompAck at cycle A clears its flag at A+1, where the entry is picked for completion
      ack_at = cyc + 2;
      ack.r = first;
      ack.due = ack_at;
      ack.src = first.src;
      ack.txn = agent_txn_t'(first.id);
      ack.opcode = RSP_COMP_ACK;
      ack.good = 1'b1;
      ack_q.push_back(ack);
      second.op = REQ_READ_SHARED;
      second.rpool = RPOOL_COH;
      second.src = 5'd7;
      second.txn = agent_txn_next[7]++;
      second.line = first.line;
      second.idx = next_idx++;
      target = ack_at + 1 + offset;
      while (cyc < target && !hung) begin
        step();
      end
      new_q.push_back(second);
      sent_count++;
      while ((second.rel_cyc < 0 || first.rel_cyc < 0) && !hung) begin
        step();
      end
      check(second.acc_cyc == target, "second request accepted in its planned cycle");
      check(first.cmpl_cyc == ack_at + 2, "completion two cycles after the CompAck");
      check(second.head_alloc == (second.acc_cyc >= ack_at + 1), $sformatf(
            "offset %0d: request in cycle %0d, predecessor completing in %0d, head %0b",
            offset,
            second.acc_cyc,
            ack_at + 1,
            second.head_alloc
            ));
      repeat (10) step();
    end
    wait_idle(5000);
    end_test();
  endtask

  // Evictions kill speculative data on their lines, many while a head's read is in flight
  task automatic t_kill();
    start_test("kill");
    k_lines = 40;
    k_req_total = 800;
    k_req_pct = 40;
    k_kill_pct = 2;
    k_kill_plan_pct = 40;
    k_mem_lat_min = 6;
    k_mem_lat_max = 40;
    k_late_done_pct = 50;
    k_rd_ready_pct = 70;
    k_w_vic = 10;
    apply_reset(3);
    wait_idle(100000);
    end_test();
  endtask

  // Kills of lines whose entries have every answer but wait for the completion pick, as when a
  // new head of the line commits and its writeback of I names the line. The answers bunch up as
  // in answered_heads, so several entries wait for the pick at once.
  task automatic t_kill_answered();
    start_test("kill_answered");
    knobs_answer_burst();
    k_kill_answered_pct = 30;
    k_kill_pct = 2;
    line_rounds(2);
    check(n_kill_answered > 0, "no kill named the line of an entry waiting for its pick");
    end_test();
    $display("  kills of a line with an answered entry %0d", n_kill_answered);
  endtask

  // Many lines owned elsewhere: heads that forward and drop their speculative reads
  task automatic t_forward_heads();
    start_test("forward_heads");
    k_lines = 48;
    k_req_total = 1200;
    k_req_pct = 40;
    k_w_rs = 45;
    k_w_ru = 40;
    k_w_vic = 10;
    k_w_io = 5;
    k_mem_lat_min = 8;
    k_mem_lat_max = 80;
    k_late_done_pct = 50;
    k_hu_pct = 10;
    k_bad_ack_pct = 2;
    apply_reset(3);
    wait_idle(100000);
    end_test();
  endtask

  // Exhaustion: nothing completes until the slice is full, then everything drains
  task automatic t_pools();
    int peak;
    start_test("pools");
    knobs_fill_slice();
    apply_reset(3);
    repeat (600) step();
    peak = int'(trk_ras_active);
    // I/O reads take shared entries only, so the I/O write reserves stay free
    check(peak == int'(POOL_SHARED_SIZE) + RSV_VICTIM, $sformatf(
          "%0d entries in use when full", peak));
    check(trk_ing_room == NUM_RPOOLS'((1 << RPOOL_IO0) | (1 << RPOOL_IO1)),
          $sformatf("room %b with every pool but the I/O writes full", trk_ing_room));
    check(wait_q[RPOOL_COH].size() != 0 && wait_q[RPOOL_VICTIM].size() != 0,
          "retried requests waiting");
    k_hold = 1'b0;
    wait_idle(100000);
    end_test();
  endtask

  // Slow memory keeps the slice full, and granted requests come back 20 to 80 cycles after their
  // grants, so pools sit at GRANT_CAP grants unspent while retried requests still wait. New
  // requests are then admitted on entries that no grant can take, and admit follows the pool
  // model in every cycle.
  task automatic t_grant_cap();
    start_test("grant_cap");
    k_lines = 400;
    k_req_total = 2000;
    k_req_pct = 100;
    k_mem_lat_min = 60;
    k_mem_lat_max = 160;
    k_resend_min = 20;
    k_resend_max = 80;
    apply_reset(3);
    wait_idle(400000);
    check(n_grants > 0, "no grant made");
    check(n_admit_at_cap > 0, "no new request admitted with its pool at the cap");
    end_test();
  endtask

  // The pool on its own under a random ingress held near full, first with few releases so that
  // pools sit at their cap, then with more. Every step of admit with a pool owing exactly what its
  // cap leaves (a retry, a spent grant, both) must have been taken.
  task automatic t_pool_step();
    start_test("pool_step");
    k_req_total = 0;
    apply_reset(3);
    ps_steps = '{default: 0};
    ps_active = 1'b1;
    ps_rel_pct = 20;
    repeat (20000) step();
    ps_rel_pct = 45;
    repeat (20000) step();
    ps_active = 1'b0;
    check(ps_steps[2] > 0 && ps_steps[1] > 0 && ps_steps[3] > 0, $sformatf(
          "steps at the cap: %0d retries, %0d spends, %0d both", ps_steps[2], ps_steps[1],
          ps_steps[3]));
    $display("  pool_step: at the cap %0d retries, %0d spends, %0d both", ps_steps[2], ps_steps[1],
             ps_steps[3]);
    end_test();
  endtask

  // Stray CompAcks and pulled data checks
  task automatic t_errors();
    start_test("protocol_errors");
    k_lines = 32;
    k_req_total = 400;
    k_bad_ack_pct = 10;
    k_w_vic = 30;
    apply_reset(3);
    wait_idle(100000);
    end_test();
  endtask

  // Data responses back to back once the egress is ready again
  task automatic t_egress_stream();
    start_test("egress_stream");
    k_seq_lines = 1'b1;
    k_req_total = 64;
    k_req_pct = 100;
    knobs_reads_only();
    k_mem_lat_min = 20;
    k_mem_lat_max = 60;
    k_dat_ready_pct = 0;
    apply_reset(3);
    repeat (200) step();
    k_dat_ready_pct = 100;
    repeat (80) step();
    check(egr_streak_max >= 64, $sformatf("longest run of data responses %0d of 64", egr_streak_max
          ));
    wait_idle(20000);
    end_test();
  endtask

  // I/O writes among many reads, so that answered entries queue for the completion pick. Each
  // write must count as done for its agent's order in the cycle its COMP leaves, which is when
  // the agent may send the write that reuses its place.
  task automatic t_io_done();
    int io_writes;
    start_test("io_done_at_comp");
    k_lines = 200;
    k_req_total = 1200;
    k_req_pct = 100;
    k_w_rs = 50;
    k_w_ru = 10;
    k_w_vic = 0;
    k_w_io = 0;
    k_w_iow = 40;
    k_dir_ready_pct = 100;
    k_rd_ready_pct = 100;
    k_wr_ready_pct = 100;
    k_dat_ready_pct = 100;
    k_rsp_ready_pct = 100;
    k_mem_lat_min = 4;
    k_mem_lat_max = 12;
    k_ack_delay = 2;
    apply_reset(3);
    wait_idle(100000);
    io_writes = 0;
    foreach (reqs[i]) begin
      io_writes += int'(is_io_write(reqs[i].op));
    end
    check(io_writes > 0 && n_io_done == io_writes,
          $sformatf("%0d I/O writes counted done, %0d sent", n_io_done, io_writes));
    check(n_io_done_early > 0, "no I/O write answered while completions were queued");
    $display("  I/O writes %0d, done with completions queued %0d", n_io_done, n_io_done_early);
    end_test();
  endtask

  // Ordered I/O writes, some allowed to look up at their allocation and some only later. None
  // may reach the directory before it is allowed, and every one must once it is.
  task automatic t_io_lookup_gate();
    start_test("io_lookup_gate");
    k_lines = 24;
    k_req_total = 1200;
    k_req_pct = 80;
    k_w_rs = 30;
    k_w_ru = 20;
    k_w_vic = 0;
    k_w_io = 0;
    k_w_iow = 50;
    k_io_gate = 1'b1;
    k_dir_ready_pct = 70;
    apply_reset(3);
    wait_idle(200000);
    check(n_io_open_alloc > 0 && n_io_open_late > 0, $sformatf(
          "ordered writes allowed at allocation %0d, later %0d", n_io_open_alloc, n_io_open_late));
    $display("  ordered I/O writes allowed at allocation %0d, later %0d", n_io_open_alloc,
             n_io_open_late);
    end_test();
  endtask

  // Everything at once with backpressure everywhere
  task automatic t_random(int seed_offset);
    start_test($sformatf("random_%0d", seed_offset));
    k_lines = (seed_offset == 1) ? 12 : 40;
    k_req_total = 1500;
    k_req_pct = 70;
    knobs_backpressure();
    apply_reset(3);
    wait_idle(200000);
    end_test();
  endtask

  // MD provisional results: data, responses and completion wait for the confirmation or the
  // replacing result, and the replacing result sets the entry up afresh. Kills stay off, because
  // this tracker is the SF build, where a kill also takes the speculative data.
  task automatic t_provisional();
    start_test("provisional");
    k_lines = 400;
    k_mem_lat_min = 10;
    k_req_total = 1500;
    k_req_pct = 70;
    knobs_backpressure();
    k_kill_pct = 0;
    k_prov_pct = 100;
    apply_reset(3);
    wait_idle(200000);
    check(n_prov > 50 && n_confirm > 20 && n_prov - n_confirm > 20, $sformatf(
          "%0d provisional results, %0d confirmed", n_prov, n_confirm));
    end_test();
  endtask

  // Directed requests
  function automatic line_addr_t line_of(int index);
    return (line_addr_t'(k_line_base) + line_addr_t'(index)) << SLICE_W;
  endfunction

  function automatic req_c send(req_opcode_e op, int agent, line_addr_t line);
    req_c r = new;
    r.op = op;
    r.rpool = (op == REQ_VICTIM_CLEAN || op == REQ_VICTIM_DIRTY) ? RPOOL_VICTIM : RPOOL_COH;
    enqueue(r, agent, line);
    k_req_total++;
    return r;
  endfunction

  task automatic wait_released(req_c r, int budget);
    int start = cyc;
    while (r.rel_cyc < 0 && !hung && cyc - start < budget) begin
      step();
    end
    check(r.rel_cyc >= 0, $sformatf(
          "request %0d (%s from %0d) not released", r.idx, r.op.name(), r.src));
  endtask

  function automatic bit no_memory_or_data(req_c r);
    return r.reads.size() == 0 && r.dat_cyc < 0 && r.pull_cyc < 0 && r.wr_cyc < 0;
  endfunction

  function automatic bit rsp_is(rsp_msg_t m, rsp_opcode_e op, req_c r, grant_state_e st, int acks);
    return m.opcode == op && m.src == HOME_ID && m.tgt == r.src && m.txn == r.txn
        && m.home_txn == trk_id_t'(r.id) && m.state == st && int'(m.ack_cnt) == acks;
  endfunction

  // Every row of Upgrade, Victim and the two reads against every state, with and without
  // known holders
  task automatic t_decide_table();
    int mismatches = 0;
    req_opcode_e ops[5] = '{
        REQ_READ_SHARED,
        REQ_READ_UNIQUE,
        REQ_UPGRADE,
        REQ_VICTIM_CLEAN,
        REQ_VICTIM_DIRTY
    };
    agent_vec_t vecs[$];
    start_test("decide_table");
    foreach (ops[o]) begin
      for (int agent = 0; agent <= NUM_CACHE_AGENTS; agent++) begin
        for (int hu = 0; hu < 2; hu++) begin
          for (int st = 0; st < 3; st++) begin
            vecs.delete();
            if (st == int'(DIR_I)) begin
              vecs.push_back('0);
            end else if (st == int'(DIR_E)) begin
              for (int owner = 0; owner < NUM_CACHE_AGENTS; owner++) begin
                vecs.push_back(agent_vec_t'(1) << owner);
              end
            end else begin
              vecs.push_back('1);
              vecs.push_back(agent_vec_t'(1) << (agent % NUM_CACHE_AGENTS));
              vecs.push_back(agent_vec_t'(1) << ((agent + 1) % NUM_CACHE_AGENTS));
              for (int k = 0; k < 6; k++) begin
                vecs.push_back(agent_vec_t'($urandom()) | agent_vec_t'(1));
              end
            end
            foreach (vecs[v]) begin
              dir_result_t exp;
              bit          exp_take;
              bit          exp_err;
              bit          same;
              exp = decide_row(ops[o], agent_id_t'(agent), dir_state_e'(st), vecs[v], bit'(hu),
                               exp_take, exp_err);
              dd_opcode = ops[o];
              dd_agent = agent_id_t'(agent);
              dd_state = dir_state_e'(st);
              dd_vec = vecs[v];
              dd_unknown = 1'(hu);
              #1;
              same = dd_take_way == exp_take && dd_proto_err == exp_err
                  && dd.next_state == exp.next_state && dd.next_vec == exp.next_vec
                  && dd.mem_data == exp.mem_data && dd.grant_state == exp.grant_state
                  && dd.ack_cnt == exp.ack_cnt && dd.fwd == exp.fwd
                  && (!exp.fwd || (dd.fwd_opcode == exp.fwd_opcode && dd.fwd_tgt == exp.fwd_tgt))
                  && dd.inv_vec == exp.inv_vec && dd.invwb_vec == exp.invwb_vec
                  && dd.rsp == exp.rsp && (!exp.rsp || dd.rsp_opcode == exp.rsp_opcode)
                  && dd.data_rsp == exp.data_rsp && dd.pull == exp.pull
                  && dd.compack == exp.compack && dd.mem_write == exp.mem_write
                  && dd.holders_unknown == exp.holders_unknown;
              if (!same) begin
                mismatches++;
                if (mismatches <= 5) begin
                  $display(
                      "  %s from %0d, %s %h, unknown %0d: take %0d err %0d next %s %h rsp %0d %s, model take %0d err %0d next %s %h rsp %0d %s",
                      ops[o].name(), agent, dd_state.name(), vecs[v], hu, dd_take_way, dd_proto_err,
                      dd.next_state.name(), dd.next_vec, dd.rsp, dd.rsp_opcode.name(), exp_take,
                      exp_err, exp.next_state.name(), exp.next_vec, exp.rsp, exp.rsp_opcode.name());
                end
              end
              check(same, "decision differs from the table");
            end
          end
        end
      end
    end

    // A few rows spelled out
    dd_opcode = REQ_UPGRADE;
    dd_agent = 5'd5;
    dd_state = DIR_S;
    dd_vec = 16'h0228;
    dd_unknown = 1'b0;
    #1;
    check(
        dd.rsp && dd.rsp_opcode == RSP_UPG_ACK && dd.ack_cnt == 5'd2 && dd.inv_vec == 16'h0208
          && dd.next_state == DIR_E && dd.next_vec == 16'h0020 && dd.compack && dd_take_way,
        "Upgrade from sharer 5 of {3, 5, 9}");
    dd_vec = 16'h0208;
    #1;
    check(
        dd.rsp_opcode == RSP_UPG_FAIL && dd.next_state == DIR_S && dd.next_vec == 16'h0208
          && !dd.compack && !dd_take_way && dd.inv_vec == '0,
        "Upgrade from 5, no longer a sharer");
    dd_state = DIR_E;
    dd_vec   = 16'h0020;
    #1;
    check(
        dd.rsp_opcode == RSP_UPG_ACK && dd.ack_cnt == '0 && dd_proto_err && dd.compack
          && dd.next_state == DIR_E && dd.next_vec == 16'h0020,
        "Upgrade from the recorded owner");
    dd_opcode = REQ_VICTIM_DIRTY;
    #1;
    check(
        dd.pull && dd.mem_write && dd.rsp_opcode == RSP_VIC_ACK && dd.next_state == DIR_I
          && dd_take_way && !dd.mem_data,
        "dirty Victim from the owner");
    dd_opcode = REQ_VICTIM_CLEAN;
    #1;
    check(!dd.pull && !dd.mem_write && dd.rsp_opcode == RSP_VIC_ACK && dd.next_state == DIR_I,
          "clean Victim from the owner");
    dd_opcode = REQ_VICTIM_DIRTY;
    dd_state = DIR_S;
    dd_vec = 16'h0060;
    #1;
    check(!dd.pull && !dd.mem_write && dd.next_state == DIR_S && dd.next_vec == 16'h0040,
          "dirty Victim from a sharer is only removed");
    dd_vec = 16'h0040;
    #1;
    check(!dd.pull && dd.rsp_opcode == RSP_VIC_ACK && dd.next_vec == 16'h0040 && !dd_take_way,
          "stale Victim");
    dd_state = DIR_I;
    dd_vec = '0;
    dd_unknown = 1'b1;
    #1;
    check(
        !dd.pull && dd.rsp_opcode == RSP_VIC_ACK && dd.invwb_vec == '1 && dd.holders_unknown
          && !dd_take_way,
        "Victim with unknown holders on a miss");
    dd_opcode = REQ_READ_SHARED;
    #1;
    check(
        dd.invwb_vec == '1 && dd.mem_data && dd.data_rsp && dd.grant_state == GS_E
          && dd.next_state == DIR_E && dd.next_vec == 16'h0020 && dd_take_way,
        "ReadShared with unknown holders");
    end_test();
  endtask

  // Upgrade won by a sharer, then lost by a sharer it invalidated, then from the owner
  task automatic t_upgrade();
    line_addr_t line;
    req_c       win;
    req_c       lose;
    req_c       own;
    start_test("upgrade");
    k_req_total = 0;
    k_req_pct   = 0;
    apply_reset(3);
    line = line_of(5);
    dir_st[line] = DIR_S;
    dir_vec[line] = 16'h0228;
    win = send(REQ_UPGRADE, 5, line);
    lose = send(REQ_UPGRADE, 3, line);
    wait_released(win, 2000);
    wait_released(lose, 2000);
    check(rsp_is(win.final_msg, RSP_UPG_ACK, win, GS_E, 2), "UPG_ACK in E with two InvAcks");
    check(no_memory_or_data(win), "winning Upgrade without data or memory");
    check(win.ack_cyc >= 0 && win.ack_cyc > win.rsp_cyc && win.cmpl_cyc >= win.ack_cyc + 2,
          "winning Upgrade completes on its CompAck");
    check(lose.lk_cyc > win.cmpl_cyc, "losing Upgrade looked up after the winner completed");
    check(rsp_is(lose.final_msg, RSP_UPG_FAIL, lose, GS_I, 0), "UPG_FAIL");
    check(no_memory_or_data(lose) && lose.ack_cyc < 0 && lose.cmpl_cyc >= lose.rsp_cyc + 2,
          "losing Upgrade completes once UPG_FAIL is sent, without a CompAck");
    own = send(REQ_UPGRADE, 5, line);
    wait_released(own, 2000);
    check(rsp_is(own.final_msg, RSP_UPG_ACK, own, GS_E, 0) && own.ack_cyc >= 0,
          "Upgrade from the recorded owner acknowledged without InvAcks");
    wait_idle(2000);
    end_test();
  endtask

  // Victims from the owner, dirty and clean, from a sharer and stale ones
  task automatic t_victim();
    req_c dirty;
    req_c clean;
    req_c sharer;
    req_c stale;
    req_c stale_i;
    start_test("victim");
    k_req_total = 0;
    k_req_pct = 0;
    k_wr_ready_pct = 40;
    apply_reset(3);
    dir_st[line_of(1)] = DIR_E;
    dir_vec[line_of(1)] = 16'h0010;
    dir_st[line_of(2)] = DIR_E;
    dir_vec[line_of(2)] = 16'h0040;
    dir_st[line_of(3)] = DIR_S;
    dir_vec[line_of(3)] = 16'h0050;
    dir_st[line_of(4)] = DIR_E;
    dir_vec[line_of(4)] = 16'h0004;
    dirty = send(REQ_VICTIM_DIRTY, 4, line_of(1));
    clean = send(REQ_VICTIM_CLEAN, 6, line_of(2));
    sharer = send(REQ_VICTIM_DIRTY, 6, line_of(3));
    stale = send(REQ_VICTIM_DIRTY, 7, line_of(4));
    stale_i = send(REQ_VICTIM_CLEAN, 1, line_of(6));
    wait_released(dirty, 2000);
    wait_released(clean, 2000);
    wait_released(sharer, 2000);
    wait_released(stale, 2000);
    wait_released(stale_i, 2000);
    check(rsp_is(dirty.pull_msg, RSP_DATA_PULL, dirty, GS_I, 0), "DATA_PULL names the entry");
    check(
        dirty.wr_cyc > dirty.beat_cyc && dirty.beats_done == BEATS && dirty.reads.size() == 0
          && dirty.dat_cyc < 0,
        "pulled line written once, after both beats");
    check(rsp_is(dirty.final_msg, RSP_VIC_ACK, dirty, GS_I, 0) && dirty.rsp_cyc > dirty.held_cyc,
          "VIC_ACK once the write is held");
    check(dirty.rel_cyc > dirty.free_cyc, "released once the memory interface let go");
    check(rsp_is(clean.final_msg, RSP_VIC_ACK, clean, GS_I, 0) && no_memory_or_data(clean),
          "clean Victim from the owner");
    check(rsp_is(sharer.final_msg, RSP_VIC_ACK, sharer, GS_I, 0) && no_memory_or_data(sharer),
          "Victim from a sharer");
    check(rsp_is(stale.final_msg, RSP_VIC_ACK, stale, GS_I, 0) && no_memory_or_data(stale),
          "stale Victim under another owner");
    check(rsp_is(stale_i.final_msg, RSP_VIC_ACK, stale_i, GS_I, 0) && no_memory_or_data(stale_i),
          "stale Victim of a line not in the directory");
    check(dir_st[line_of(1)] == DIR_I && dir_st[line_of(2)] == DIR_I && dir_vec[line_of(3
          )] == 16'h0010 && dir_vec[line_of(4)] == 16'h0004, "directory model after the Victims");
    wait_idle(2000);
    end_test();
  endtask

  // Holders unknown: nothing granted before all answers, dirty data written back, memory read
  // only after the last answer when none was dirty
  task automatic t_holders_unknown();
    req_c rd_clean;
    req_c rd_dirty;
    req_c vic;
    req_c upg;
    start_test("holders_unknown");
    k_req_total = 0;
    k_req_pct = 0;
    k_hu_force = 1;
    k_mem_lat_min = 30;
    k_mem_lat_max = 40;
    k_late_done_pct = 0;
    k_rd_ready_pct = 100;
    apply_reset(3);
    k_dirty_force = 0;
    rd_clean = send(REQ_READ_SHARED, 2, line_of(1));
    wait_released(rd_clean, 3000);
    check(rd_clean.reads.size() == 2 && rd_clean.reads[0].spec && rd_clean.reads[0].dropped,
          "speculative read dropped, one read after the answers");
    check(!rd_clean.reads[1].spec && rd_clean.reads[1].acc_cyc > rd_clean.snp_cyc,
          "memory read only after the last answer");
    check(rd_clean.dat_cyc > rd_clean.reads[1].data_cyc && rd_clean.wr_cyc < 0,
          "data response from that read, nothing written");

    k_dirty_force = 1;
    rd_dirty = send(REQ_READ_UNIQUE, 3, line_of(2));
    wait_released(rd_dirty, 3000);
    check(rd_dirty.reads.size() == 1 && rd_dirty.reads[0].dropped,
          "speculative read dropped and no memory read with a dirty answer");
    check(rd_dirty.wr_cyc > rd_dirty.snp_cyc && rd_dirty.dat_cyc > rd_dirty.snp_cyc,
          "dirty answer written back and sent as the data");

    dir_st[line_of(3)] = DIR_E;
    dir_vec[line_of(3)] = 16'h0010;
    vic = send(REQ_VICTIM_DIRTY, 4, line_of(3));
    wait_released(vic, 3000);
    check(vic.pull_cyc < 0 && vic.wr_cyc > vic.snp_cyc && vic.rsp_cyc > vic.held_cyc && rsp_is(
          vic.final_msg, RSP_VIC_ACK, vic, GS_I, 0),
          "Victim answered after the broadcast, the dirty answer written back");

    k_dirty_force = 0;
    dir_st[line_of(4)] = DIR_S;
    dir_vec[line_of(4)] = 16'h0060;
    upg = send(REQ_UPGRADE, 5, line_of(4));
    wait_released(upg, 3000);
    check(rsp_is(upg.final_msg, RSP_UPG_FAIL, upg, GS_I, 0
          ) && upg.rsp_cyc > upg.snp_cyc && no_memory_or_data(upg) && upg.ack_cyc < 0,
          "Upgrade fails after the broadcast");
    wait_idle(3000);
    end_test();
  endtask

  // Eviction entries: two held, one taken every cycle, released by the engine, never chained
  task automatic t_eviction_entries();
    start_test("eviction_entries");
    k_lines = 4;
    k_req_total = 150;
    k_req_pct = 40;
    knobs_reads_only();
    k_check_lookup_timing = 1'b1;
    k_evc_life_min = 20;
    k_evc_life_max = 120;
    apply_reset(3);
    repeat (3) step();
    check(trk_dir_evc_held == EVC_HELD_CNT_W'(EVC_HELD), "two entries held after reset");
    k_evc_pct = 100;
    repeat (30) step();
    k_evc_pct = 10;
    check(n_evc_streak >= 30, $sformatf("evictions taken back to back for %0d cycles", n_evc_streak
          ));
    wait_idle(50000);
    check(n_rel_pair > 0, "no eviction entry released in the cycle of a request release");
    check(trk_dir_evc_held == EVC_HELD_CNT_W'(EVC_HELD), "two entries held again once idle");
    end_test();
  endtask

  // Evictions while the slice is full: holds come from the eviction reserve and then from
  // shared entries nobody has claimed
  task automatic t_eviction_pools();
    start_test("eviction_pools");
    knobs_fill_slice();
    k_evc_pct = 20;
    k_evc_life_min = 100;
    k_evc_life_max = 400;
    apply_reset(3);
    repeat (600) step();
    check(trk_ing_room == NUM_RPOOLS'((1 << RPOOL_IO0) | (1 << RPOOL_IO1)),
          $sformatf("room %b with every pool but the I/O writes full", trk_ing_room));
    check(n_evc > int'(RSV_EVICT), "evictions beyond the reserve");
    k_hold = 1'b0;
    wait_idle(100000);
    end_test();
  endtask

  // Everything at once, with Upgrades, holders unknown and evictions
  task automatic t_random_all();
    start_test("random_all");
    k_lines = 24;
    k_req_total = 1500;
    k_req_pct = 70;
    k_w_rs = 30;
    k_w_ru = 30;
    k_w_vic = 15;
    k_w_upg = 15;
    k_w_io = 10;
    knobs_backpressure();
    k_evc_pct = 10;
    apply_reset(3);
    wait_idle(200000);
    end_test();
  endtask

  // Reset under traffic, then a request in the first cycle after reset
  task automatic t_reset();
    start_test("reset_mid_traffic");
    k_lines = 8;
    k_req_total = 2000;
    k_req_pct = 80;
    apply_reset(3);
    repeat (urand(200, 400)) step();
    check(trk_ras_active != '0, "traffic in flight before the reset");
    k_req_total = 200;
    @(posedge clk);
    #2;
    apply_reset(5);
    make_request();
    drive_ingress();
    check(ing_trk_req_valid, "request offered in the first cycle after reset");
    wait_idle(50000);
    end_test();
  endtask

  initial begin
    int seed;
    rst_n = 1'b0;
    cyc = 0;
    checks = 0;
    next_idx = 0;
    tests_passed = 0;
    tests_failed = 0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    ps_active = 1'b0;
    defaults();
    drive_idle();
    model_reset();
    t_decide_table();
    t_spec_timing();
    t_chains();
    t_bypass();
    t_answered_heads();
    t_kill();
    t_kill_answered();
    t_forward_heads();
    t_pools();
    t_grant_cap();
    t_pool_step();
    t_errors();
    t_egress_stream();
    t_io_done();
    t_io_lookup_gate();
    t_random(1);
    t_random(2);
    t_reset();
    t_upgrade();
    t_victim();
    t_holders_unknown();
    t_eviction_entries();
    t_eviction_pools();
    t_random_all();
    t_provisional();
    $display("tracker: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) begin
      $fatal(1, "tracker unit test failed");
    end
    $finish;
  end

endmodule
