// Directory pipeline and eviction engine unit test against a behavioural directory, with the
// tracker's held entries, the snoop engine and the memory interface modelled around them
module tb_wf_dir_pipe;
  import wf_pkg::*;

  localparam int unsigned SweepCycles = 256;
  localparam int unsigned MetaLsb = SF_WAYS * SF_ENTRY_W;
  localparam int unsigned DegradedBit = MetaLsb + SF_PLRU_W;
  // Every line the directory of one slice sees carries the slice's interleave bits
  localparam logic [SLICE_W-1:0] SliceId = 4'd11;

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------

  logic        clk;
  logic        rst_n;
  logic        trk_dir_req_valid;
  dir_lookup_t trk_dir_req;
  logic        dir_trk_req_ready;
  logic        trk_dir_cmpl_valid;
  trk_id_t     trk_dir_cmpl_id;
  logic        dir_res_valid;
  dir_result_t dir_res;
  logic        dir_ing_init_done;
  cfg_t        cfg;
  err_evt_t    dir_ras_err;
  perf_vec_t   dir_perf;
  logic        snp_dir_stall;
  bit          stall_random = 1'b0;
  logic        dir_trk_reissue_valid;
  trk_id_t     dir_trk_reissue_id;
  err_evt_t    dir_park_ras_err;

  // Eviction port
  logic        [EVC_HELD_CNT_W-1:0] trk_dir_evc_held;
  trk_id_t                          trk_dir_evc_id;
  logic                             dir_trk_evc_valid;
  evict_req_t                       dir_trk_evc;
  logic                             dir_evc_park_valid;
  line_addr_t                       dir_evc_park_line;
  line_addr_t                       dir_evc_look_line;
  logic                             evc_dir_look_hit;
  logic        [     EVC_CNT_W-1:0] evc_dir_free;
  logic                             evc_dir_done_valid;
  sf_set_t                          evc_dir_done_set;
  logic                             evc_snp_valid;
  evict_req_t                       evc_snp;
  logic                             snp_evc_done_valid;
  snp_done_t                        snp_evc_done;
  logic                             evc_trk_kill_valid;
  line_addr_t                       evc_trk_kill_line;
  logic                             evc_trk_rel_valid;
  trk_id_t                          evc_trk_rel_id;
  logic                             evc_mem_hold_valid;
  line_addr_t                       evc_mem_hold_line;
  logic                             evc_mem_cancel_valid;
  line_addr_t                       evc_mem_cancel_line;
  logic                             evc_mem_wr_valid;
  mem_wr_req_t                      evc_mem_wr;
  logic                             mem_evc_wr_ready;
  logic                             mem_evc_wr_free_valid;
  trk_id_t                          mem_evc_wr_free_id;
  perf_vec_t                        evc_perf;

  // Snoop engine backpressure at random in the random tests, which must only delay lookups
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_dir_stall <= 1'b0;
    end else begin
      snp_dir_stall <= stall_random && ($urandom_range(15) == 0);
    end
  end

  wf_dir_pipe #(
      .VARIANT(VAR_SF)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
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
      .mem_dir_meta_valid(1'b0),
      .mem_dir_meta      ('0),
      .cfg               (cfg),
      .dir_ras_err       (dir_ras_err),
      .dir_park_ras_err  (dir_park_ras_err),
      .dir_perf          (dir_perf)
  );

  // Park table errors seen. The tracker model issues a dropped lookup again from its own copy.
  int          park_err_count = 0;
  err_evt_t    park_err_last;
  int          reissue_count = 0;
  trk_id_t     reissue_last;

  wf_evict u_evict (
      .clk                  (clk),
      .rst_n                (rst_n),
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
      .mem_evc_wr_free_valid(mem_evc_wr_free_valid),
      .mem_evc_wr_free_id   (mem_evc_wr_free_id),
      .evc_perf             (evc_perf)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------------

  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("%0t FAIL %s", $time, what);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Addresses, written from the set and tag definitions
  // ---------------------------------------------------------------------------------------------

  // The index's upper three-bit groups fold into the bank bits; the fold is its own inverse
  function automatic sf_set_t tb_bank_fold(input sf_set_t index);
    return {index[10:3], index[2:0] ^ index[5:3] ^ index[8:6] ^ {1'b0, index[10:9]}};
  endfunction

  function automatic sf_set_t tb_set_of(input line_addr_t line);
    logic [ADDR_W-1:0] pa;
    pa = {line, 6'b0};
    return tb_bank_fold(pa[20:10] ^ pa[31:21]);
  endfunction

  function automatic sf_tag_t tb_tag_of(input line_addr_t line);
    logic [ADDR_W-1:0] pa;
    pa = {line, 6'b0};
    return pa[47:21];
  endfunction

  function automatic line_addr_t make_line(input sf_set_t set, input sf_tag_t tag);
    logic [ADDR_W-1:0] pa;
    pa        = '0;
    pa[47:21] = tag;
    pa[20:10] = tb_bank_fold(set) ^ tag[10:0];
    pa[9:6]   = SliceId;
    return pa[47:6];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // RAM backdoor: bank = set[2:0], row = set[10:3], way w at bits [52w +: 52] as {check, data}
  // ---------------------------------------------------------------------------------------------

  `define TB_BANK(b) u_dut.u_ram.g_bank[b]
  `define TB_RD(b) {`TB_BANK(b).g_macro[2].g_256.u_sram.backdoor_read(row), \
                  `TB_BANK(b).g_macro[1].g_256.u_sram.backdoor_read(row), \
                  `TB_BANK(b).g_macro[0].g_256.u_sram.backdoor_read(row)}
  `define TB_WR(b) begin \
    `TB_BANK(b).g_macro[0].g_256.u_sram.backdoor_write(row, data[255:0]); \
    `TB_BANK(b).g_macro[1].g_256.u_sram.backdoor_write(row, data[511:256]); \
    `TB_BANK(b).g_macro[2].g_256.u_sram.backdoor_write(row, data[767:512]); \
  end

  function automatic logic [SF_ROW_W-1:0] ram_read(input sf_set_t set);
    logic [SF_ROW_ADDR_W-1:0] row;
    row = set[10:3];
    case (set[2:0])
      3'd0: return `TB_RD(0);
      3'd1: return `TB_RD(1);
      3'd2: return `TB_RD(2);
      3'd3: return `TB_RD(3);
      3'd4: return `TB_RD(4);
      3'd5: return `TB_RD(5);
      3'd6: return `TB_RD(6);
      default: return `TB_RD(7);
    endcase
  endfunction

  task automatic ram_write(input sf_set_t set, input logic [SF_ROW_W-1:0] data);
    logic [SF_ROW_ADDR_W-1:0] row;
    row = set[10:3];
    case (set[2:0])
      3'd0: `TB_WR(0)
      3'd1: `TB_WR(1)
      3'd2: `TB_WR(2)
      3'd3: `TB_WR(3)
      3'd4: `TB_WR(4)
      3'd5: `TB_WR(5)
      3'd6: `TB_WR(6)
      default: `TB_WR(7)
    endcase
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reference directory and transaction bookkeeping
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    dir_state_e state;
    agent_vec_t vec;
    sf_way_t    way;
  } ref_line_t;

  typedef struct packed {
    logic [SF_WAYS-1:0]                  valid;
    logic [SF_WAYS-1:0][LINE_ADDR_W-1:0] line;
    logic                                degraded;
  } ref_set_t;

  typedef struct packed {
    sf_set_t set;
    sf_way_t way;
    trk_id_t trk_id;
    longint  commit;
    longint  cmpl;
  } busy_rec_t;

  typedef struct packed {
    trk_id_t trk_id;
    longint  due;
  } cmpl_rec_t;

  ref_line_t   ref_dir             [line_addr_t];
  ref_set_t    ref_sets            [   sf_set_t];
  busy_rec_t   busy_hist           [          $];
  cmpl_rec_t   cmpl_q              [          $];
  dir_lookup_t drv_q               [          $];
  bit          line_open           [line_addr_t];
  bit          ce_plant            [   sf_set_t];
  int          ue_plant            [   sf_set_t];

  bit          open_valid          [TRK_ENTRIES];
  dir_lookup_t open_lookup         [TRK_ENTRIES];
  longint      open_accept         [TRK_ENTRIES];
  bit          trk_used            [TRK_ENTRIES];

  longint      cycle = 0;
  longint      sweep_cycles = 0;
  longint      reset_release = 0;
  longint      first_accept = -1;
  int unsigned park_count = 0;
  int unsigned result_count = 0;
  int unsigned accept_count = 0;
  int unsigned ce_count = 0;
  int unsigned ue_count = 0;
  bit          auto_cmpl = 1'b1;

  // Evictions: the tracker's held entries, the snoop engine's answers and the memory side
  typedef struct packed {
    line_addr_t line;
    dir_state_e state;
    agent_vec_t vec;
    trk_id_t    trk_id;
    longint     created;
    longint     answered;
    longint     done;
    longint     written;
    longint     freed;
    bit         dirty;
    bit         cancelled;
  } evc_rec_t;

  typedef struct packed {
    trk_id_t trk_id;
    bit      dirty;
    longint  due;
  } evc_ans_t;

  typedef struct packed {
    trk_id_t trk_id;
    longint  due;
  } evc_free_t;

  evc_rec_t    evc_recs            [trk_id_t];
  evc_rec_t    evc_history         [$];
  evc_ans_t    evc_ans_q           [$];
  evc_free_t   evc_free_q          [$];
  trk_id_t     held_q              [$];
  line_addr_t  parked_on_evc       [$];
  int unsigned held_limit = EVC_HELD;
  bit          snoop_hold = 1'b0;
  int unsigned snoop_delay_min = 2;
  int unsigned snoop_delay_max = 12;
  int unsigned dirty_percent = 50;
  int unsigned wr_ready_percent = 70;
  int unsigned evict_count = 0;
  int unsigned evc_done_count = 0;
  int unsigned evc_rel_count = 0;

  // Misses of one watched set must commit in the order they were accepted
  bit          order_watch = 1'b0;
  sf_set_t     order_set;
  longint      order_last_accept = -1;
  bit          miss_order_ok = 1'b1;
  int unsigned cmpl_delay_max = 20;

  function automatic void clear_model();
    ref_dir.delete();
    ref_sets.delete();
    busy_hist.delete();
    cmpl_q.delete();
    drv_q.delete();
    line_open.delete();
    ce_plant.delete();
    ue_plant.delete();
    for (int unsigned id = 0; id < TRK_ENTRIES; id++) begin
      open_valid[id] = 1'b0;
      trk_used[id]   = 1'b0;
    end
    park_count   = 0;
    evc_recs.delete();
    evc_history.delete();
    evc_ans_q.delete();
    evc_free_q.delete();
    held_q.delete();
    parked_on_evc.delete();
    evict_count    = 0;
    evc_done_count = 0;
    evc_rel_count  = 0;
    ce_count     = 0;
    ue_count     = 0;
    first_accept = -1;
  endfunction

  function automatic ref_set_t get_set(input sf_set_t set);
    if (!ref_sets.exists(set)) begin
      ref_sets[set] = '0;
    end
    return ref_sets[set];
  endfunction

  // A way is busy for a lookup whose result is in cycle c if its transaction committed before
  // c and had not completed before the lookup's busy compare in c-2
  function automatic bit ref_busy(input sf_set_t set, input sf_way_t way, input longint now);
    foreach (busy_hist[index]) begin
      if ((busy_hist[index].set == set) && (busy_hist[index].way == way)
          && (busy_hist[index].commit <= now - 1)
          && ((busy_hist[index].cmpl < 0) || (busy_hist[index].cmpl >= now - 2))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic ack_cnt_t count_ones(input agent_vec_t vec);
    ack_cnt_t count = '0;
    for (int unsigned agent = 0; agent < NUM_CACHE_AGENTS; agent++) begin
      count += ack_cnt_t'(vec[agent]);
    end
    return count;
  endfunction

  // Decision table on the main path
  function automatic dir_result_t ref_decide(input dir_lookup_t lookup, input bit present,
                                             input ref_line_t line, input bit unknown,
                                             output bit proto);
    dir_result_t expect_res;
    bit          is_read;
    bit          cache_req;
    agent_vec_t  req_bit;
    bit          unique_req;

    expect_res = '0;
    expect_res.trk_id = lookup.trk_id;
    expect_res.opcode = lookup.opcode;
    expect_res.req_agent = lookup.req_agent;
    expect_res.req_txn = lookup.req_txn;
    expect_res.line_addr = lookup.line_addr;
    expect_res.set = tb_set_of(lookup.line_addr);
    expect_res.hit = present;
    expect_res.way = present ? line.way : '0;
    expect_res.prev_state = present ? line.state : DIR_I;
    expect_res.prev_vec = present ? line.vec : '0;
    expect_res.next_state = expect_res.prev_state;
    expect_res.next_vec = expect_res.prev_vec;
    expect_res.grant_state = GS_I;

    is_read = (lookup.opcode == REQ_READ_SHARED) || (lookup.opcode == REQ_READ_UNIQUE);
    unique_req = (lookup.opcode == REQ_READ_UNIQUE);
    cache_req = (lookup.req_agent < NUM_CACHE_AGENTS);
    req_bit = cache_req ? agent_vec_t'(1) << lookup.req_agent[3:0] : '0;
    proto = is_read && !cache_req;

    if (is_read && cache_req) begin
      expect_res.compack = 1'b1;
      if (unknown) begin
        expect_res.holders_unknown = 1'b1;
        expect_res.invwb_vec = '1;
        expect_res.mem_data = 1'b1;
        expect_res.data_rsp = 1'b1;
        expect_res.grant_state = GS_E;
        expect_res.next_state = DIR_E;
        expect_res.next_vec = req_bit;
      end else begin
        case (expect_res.prev_state)
          DIR_S: begin
            expect_res.mem_data = 1'b1;
            expect_res.data_rsp = 1'b1;
            if (unique_req) begin
              expect_res.grant_state = GS_E;
              expect_res.inv_vec     = expect_res.prev_vec & ~req_bit;
              expect_res.ack_cnt     = count_ones(expect_res.inv_vec);
              expect_res.next_state  = DIR_E;
              expect_res.next_vec    = req_bit;
            end else begin
              expect_res.grant_state = GS_S;
              expect_res.next_state  = DIR_S;
              expect_res.next_vec    = expect_res.prev_vec | req_bit;
            end
          end
          DIR_E: begin
            if ((expect_res.prev_vec & req_bit) != 0) begin
              proto                  = 1'b1;
              expect_res.mem_data    = 1'b1;
              expect_res.data_rsp    = 1'b1;
              expect_res.grant_state = GS_E;
              expect_res.next_state  = DIR_E;
              expect_res.next_vec    = req_bit;
            end else begin
              expect_res.fwd = 1'b1;
              for (int unsigned agent = 0; agent < NUM_CACHE_AGENTS; agent++) begin
                if (expect_res.prev_vec[agent]) begin
                  expect_res.fwd_tgt = agent_id_t'(agent);
                end
              end
              if (unique_req) begin
                expect_res.fwd_opcode  = SNP_FWD_UNIQUE;
                expect_res.grant_state = GS_E;
                expect_res.next_state  = DIR_E;
                expect_res.next_vec    = req_bit;
              end else begin
                expect_res.fwd_opcode  = SNP_FWD_SHARED;
                expect_res.grant_state = GS_S;
                expect_res.next_state  = DIR_S;
                expect_res.next_vec    = expect_res.prev_vec | req_bit;
              end
            end
          end
          default: begin
            expect_res.mem_data    = 1'b1;
            expect_res.data_rsp    = 1'b1;
            expect_res.grant_state = GS_E;
            expect_res.next_state  = DIR_E;
            expect_res.next_vec    = req_bit;
          end
        endcase
      end
    end
    return expect_res;
  endfunction

  // Fields that carry no meaning in a result are cleared before comparing
  function automatic dir_result_t normalise(input dir_result_t res);
    dir_result_t out = res;
    if (!out.fwd) begin
      out.fwd_opcode = SNP_FWD_SHARED;
      out.fwd_tgt    = '0;
    end
    if (!out.rsp) begin
      out.rsp_opcode = RSP_COMP_ACK;
    end
    return out;
  endfunction

  // Uncorrectable error seen by the pipeline: the planted way loses its line, the set degrades
  function automatic void apply_ue(input line_addr_t line);
    sf_set_t  set;
    ref_set_t entry;
    set = tb_set_of(line);
    check(ue_plant.exists(set), $sformatf("UE reported for set %h with no error placed", set));
    if (ue_plant.exists(set)) begin
      entry = get_set(set);
      if ((ue_plant[set] < SF_WAYS) && entry.valid[ue_plant[set]]) begin
        ref_dir.delete(entry.line[ue_plant[set]]);
        entry.valid[ue_plant[set]] = 1'b0;
      end
      entry.degraded = 1'b1;
      ref_sets[set]  = entry;
      ue_plant.delete(set);
    end
  endfunction

  function automatic void apply_ce(input line_addr_t line);
    sf_set_t set;
    set = tb_set_of(line);
    check(ce_plant.exists(set), $sformatf("CE reported for set %h with no error placed", set));
    ce_plant.delete(set);
  endfunction

  // An eviction covers a lookup whose result is in cycle c if it was created before c and
  // reported done no earlier than the lookup's compare in D1, in c-2
  function automatic bit evc_covers(input line_addr_t line, input longint now);
    foreach (evc_recs[id]) begin
      if ((evc_recs[id].line == line) && (evc_recs[id].created < now)
          && ((evc_recs[id].done < 0) || (evc_recs[id].done >= now - 2))) begin
        return 1'b1;
      end
    end
    foreach (evc_history[index]) begin
      if ((evc_history[index].line == line) && (evc_history[index].created < now)
          && (evc_history[index].done >= now - 2)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A miss in a full set hands the old entry of the way it takes to the eviction engine
  function automatic void check_eviction(input line_addr_t line, input sf_set_t set,
                                         input sf_way_t way, input ref_set_t entry);
    line_addr_t old_line;
    evict_req_t expect_evc;
    old_line = entry.line[way];
    expect_evc = '{
        trk_id: (held_q.size() > 0) ? held_q[0] : '0,
        line_addr: old_line,
        state: ref_dir[old_line].state,
        vec: ref_dir[old_line].vec
    };
    check(held_q.size() > 0, "eviction without a held tracker entry");
    check(dir_trk_evc_valid && (dir_trk_evc == expect_evc), $sformatf(
          "miss of line %h in full set %h: eviction %0d %p, expected %p",
          line, set, dir_trk_evc_valid, dir_trk_evc, expect_evc));
    check(!ref_busy(set, way, cycle), $sformatf("miss of line %h evicted busy way %0d", line, way));
    if (dir_trk_evc_valid && (held_q.size() > 0)) begin
      evc_recs[held_q[0]] = '{
          line: old_line,
          state: expect_evc.state,
          vec: expect_evc.vec,
          trk_id: held_q[0],
          created: cycle,
          answered: -1,
          done: -1,
          written: -1,
          freed: -1,
          dirty: 1'b0,
          cancelled: 1'b0
      };
      void'(held_q.pop_front());
      evict_count++;
    end
    ref_dir.delete(old_line);
  endfunction

  function automatic bit check_result(input dir_result_t res, input bit ue_now, output bit proto);
    dir_lookup_t lookup;
    sf_set_t     set;
    ref_set_t    entry;
    ref_line_t   line;
    bit          present;
    bit          supported;
    bit          unknown;
    dir_result_t expect_res;
    dir_result_t got;
    bit          ok;

    proto = 1'b0;
    if (!open_valid[res.trk_id]) begin
      check(1'b0, $sformatf("result for entry %0d with no open lookup", res.trk_id));
      return 1'b0;
    end
    lookup = open_lookup[res.trk_id];
    set = tb_set_of(lookup.line_addr);
    entry = get_set(set);
    present = ref_dir.exists(lookup.line_addr);
    line = present ? ref_dir[lookup.line_addr] : '0;
    supported = ((lookup.opcode == REQ_READ_SHARED) || (lookup.opcode == REQ_READ_UNIQUE))
        && (lookup.req_agent < NUM_CACHE_AGENTS);
    unknown = supported && !present && (ue_now || entry.degraded);

    expect_res = ref_decide(lookup, present, line, unknown, proto);
    got = normalise(res);
    ok = 1'b1;

    check(!evc_covers(lookup.line_addr, cycle), $sformatf(
          "line %h committed while its eviction was in flight", lookup.line_addr));

    if (order_watch && !present && supported && (set == order_set)) begin
      if (open_accept[res.trk_id] < order_last_accept) begin
        miss_order_ok = 1'b0;
        $display("  miss of entry %0d accepted in cycle %0d committed after one accepted in %0d",
                 res.trk_id, open_accept[res.trk_id], order_last_accept);
      end
      order_last_accept = open_accept[res.trk_id];
    end

    // A miss takes a way that is invalid and not busy, or in a full set evicts one not busy
    if (!present) begin
      expect_res.way = got.way;
      if (supported) begin
        check(got.way < SF_WAYS, $sformatf("way %0d out of range", got.way));
        if (entry.valid == '1) begin
          check_eviction(lookup.line_addr, set, got.way, entry);
        end else begin
          check(!entry.valid[got.way], $sformatf(
                "miss of line %h took valid way %0d of set %h", lookup.line_addr, got.way, set));
          check(!dir_trk_evc_valid, $sformatf(
                "miss of line %h evicted from a set with an invalid way", lookup.line_addr));
        end
        check(!ref_busy(set, got.way, cycle), $sformatf(
              "miss of line %h took busy way %0d of set %h", lookup.line_addr, got.way, set));
      end
    end else begin
      check(!dir_trk_evc_valid, $sformatf("hit of line %h evicted", lookup.line_addr));
    end

    if (got != expect_res) begin
      ok = 1'b0;
      $display("  line %h agent %0d opcode %s present %0d unknown %0d", lookup.line_addr,
               lookup.req_agent, lookup.opcode.name(), present, unknown);
      $display("  expected %p", expect_res);
      $display("  got      %p", got);
    end
    check(ok, $sformatf("result of entry %0d", res.trk_id));

    if (supported) begin
      ref_dir[lookup.line_addr] = '{
          state: expect_res.next_state,
          vec: expect_res.next_vec,
          way: got.way
      };
      entry.valid[got.way] = 1'b1;
      entry.line[got.way] = lookup.line_addr;
      ref_sets[set] = entry;
      busy_hist.push_back('{set: set, way: got.way, trk_id: res.trk_id, commit: cycle, cmpl: -1
                          });
    end
    open_valid[res.trk_id] = 1'b0;
    if (auto_cmpl) begin
      cmpl_q.push_back('{trk_id: res.trk_id,
                       due: cycle + 1 + longint'($urandom_range(cmpl_delay_max, 0))});
    end
    return ok;
  endfunction

  // Eviction ports, sampled on the rising edge after the results of the cycle are checked
  function automatic void monitor_evictions();
    bit found;
    check(!dir_trk_evc_valid || dir_res_valid, "eviction without a result");
    check(evc_mem_hold_valid == dir_trk_evc_valid
          && (!evc_mem_hold_valid || (evc_mem_hold_line == dir_trk_evc.line_addr)),
          "placeholder not entered with the eviction");
    check(evc_snp_valid == dir_trk_evc_valid && (!evc_snp_valid || (evc_snp == dir_trk_evc)),
          "INV_WB multicast not sent with the eviction");
    check(evc_trk_kill_valid == (dir_trk_evc_valid || dir_evc_park_valid)
          && (!dir_trk_evc_valid || (evc_trk_kill_line == dir_trk_evc.line_addr))
          && (!dir_evc_park_valid || (evc_trk_kill_line == dir_evc_park_line)),
          "speculative data of the line not dropped");
    if (dir_evc_park_valid) begin
      check(dir_perf[PERF_DIR_PARK] && evc_covers(dir_evc_park_line, cycle), $sformatf(
            "lookup of line %h dropped its read without an eviction of its line",
            dir_evc_park_line));
      parked_on_evc.push_back(dir_evc_park_line);
    end
    check(evc_perf[PERF_EVICT] == dir_trk_evc_valid, "eviction event does not follow creation");

    // Answers are scheduled when the INV_WB go out. A line held S is clean in every cache.
    if (evc_snp_valid) begin
      evc_ans_q.push_back('{
          trk_id: evc_snp.trk_id,
          dirty: (evc_snp.state == DIR_E) && ($urandom_range(99, 0) < dirty_percent),
          due: cycle + longint'($urandom_range(snoop_delay_max, snoop_delay_min))
      });
    end
    if (snp_evc_done_valid) begin
      check(evc_recs.exists(snp_evc_done.trk_id), "answers for an entry with no eviction");
      if (evc_recs.exists(snp_evc_done.trk_id)) begin
        evc_recs[snp_evc_done.trk_id].answered = cycle;
        evc_recs[snp_evc_done.trk_id].dirty    = snp_evc_done.dirty;
      end
    end

    if (evc_mem_cancel_valid) begin
      found = 1'b0;
      foreach (evc_recs[id]) begin
        if ((evc_recs[id].line == evc_mem_cancel_line) && (evc_recs[id].done < 0)
            && !evc_recs[id].cancelled) begin
          found = 1'b1;
          check((evc_recs[id].answered >= 0) && (evc_recs[id].answered < cycle)
                && !evc_recs[id].dirty, $sformatf(
                "placeholder of line %h cancelled before a clean answer", evc_mem_cancel_line));
          evc_recs[id].cancelled = 1'b1;
        end
      end
      check(found, $sformatf("cancel of line %h with no eviction", evc_mem_cancel_line));
    end

    if (evc_mem_wr_valid && mem_evc_wr_ready) begin
      trk_id_t id;
      id = evc_mem_wr.trk_id;
      check(evc_recs.exists(id) && (evc_recs[id].written < 0), "write-back with no eviction");
      if (evc_recs.exists(id)) begin
        check(evc_recs[id].dirty && (evc_recs[id].answered >= 0)
              && (evc_mem_wr.line_addr == evc_recs[id].line) && (evc_mem_wr.be == '1),
              $sformatf("write-back of line %h", evc_mem_wr.line_addr));
        evc_recs[id].written = cycle;
        evc_free_q.push_back('{trk_id: id, due: cycle + longint'($urandom_range(10, 1))});
      end
    end
    if (mem_evc_wr_free_valid && evc_recs.exists(mem_evc_wr_free_id)) begin
      evc_recs[mem_evc_wr_free_id].freed = cycle;
    end

    if (evc_dir_done_valid) begin
      line_addr_t line;
      line = u_evict.line_q[u_evict.done_slot];
      found = 1'b0;
      foreach (evc_recs[id]) begin
        if ((evc_recs[id].line == line) && (evc_recs[id].done < 0)) begin
          found = 1'b1;
          check((evc_recs[id].answered >= 0) && (evc_recs[id].dirty ?
                (evc_recs[id].written >= 0) : evc_recs[id].cancelled), $sformatf(
                "eviction of line %h done before its answers and write-back", line));
          check(evc_dir_done_set == tb_set_of(line), "eviction done names another set");
          evc_recs[id].done = cycle;
        end
      end
      check(found, $sformatf("done for line %h with no eviction", line));
      evc_done_count++;
    end

    if (evc_trk_rel_valid) begin
      trk_id_t id;
      id = evc_trk_rel_id;
      check(evc_recs.exists(id), $sformatf("release of entry %0d with no eviction", id));
      if (evc_recs.exists(id)) begin
        check((evc_recs[id].done >= 0) && (evc_recs[id].done < cycle)
              && (!evc_recs[id].dirty || (evc_recs[id].freed >= 0)), $sformatf(
              "entry %0d released before its eviction was done and its slot let go", id));
        evc_history.push_back(evc_recs[id]);
        if (evc_history.size() > 64) begin
          void'(evc_history.pop_front());
        end
        evc_recs.delete(id);
        trk_used[id] = 1'b0;
        evc_rel_count++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Drivers: inputs change on the falling edge
  // ---------------------------------------------------------------------------------------------

  always @(negedge clk) begin
    int pick;
    trk_dir_req_valid = (drv_q.size() > 0);
    if (drv_q.size() > 0) begin
      trk_dir_req = drv_q[0];
    end
    pick = -1;
    foreach (cmpl_q[index]) begin
      if ((pick < 0) && (cmpl_q[index].due <= cycle)) begin
        pick = index;
      end
    end
    trk_dir_cmpl_valid = 1'b0;
    if (rst_n && (pick >= 0)) begin
      trk_dir_cmpl_valid = 1'b1;
      trk_dir_cmpl_id    = cmpl_q[pick].trk_id;
      cmpl_q.delete(pick);
    end
  end

  // Tracker: held entries refilled one a cycle from free entries up to the limit, so the count
  // seen by D2 is the one left after last cycle's take. A held entry is never taken back.
  always @(negedge clk) begin
    int id;
    if (rst_n) begin
      if (held_q.size() < held_limit) begin
        id = alloc_trk();
        if (id >= 0) begin
          held_q.push_back(trk_id_t'(id));
        end
      end
    end
    trk_dir_evc_held = EVC_HELD_CNT_W'(held_q.size());
    trk_dir_evc_id   = (held_q.size() > 0) ? held_q[0] : trk_id_t'(0);
  end

  // Snoop engine answers and the memory side of eviction write-backs
  always @(negedge clk) begin
    int pick;
    snp_evc_done_valid = 1'b0;
    snp_evc_done       = '0;
    pick = -1;
    foreach (evc_ans_q[index]) begin
      if ((pick < 0) && (evc_ans_q[index].due <= cycle)) begin
        pick = index;
      end
    end
    if (rst_n && !snoop_hold && (pick >= 0)) begin
      snp_evc_done_valid = 1'b1;
      snp_evc_done       = '{trk_id: evc_ans_q[pick].trk_id, dirty: evc_ans_q[pick].dirty};
      evc_ans_q.delete(pick);
    end
    mem_evc_wr_ready = ($urandom_range(99, 0) < wr_ready_percent);
    mem_evc_wr_free_valid = 1'b0;
    mem_evc_wr_free_id = '0;
    pick = -1;
    foreach (evc_free_q[index]) begin
      if ((pick < 0) && (evc_free_q[index].due <= cycle)) begin
        pick = index;
      end
    end
    if (rst_n && (pick >= 0)) begin
      mem_evc_wr_free_valid = 1'b1;
      mem_evc_wr_free_id    = evc_free_q[pick].trk_id;
      evc_free_q.delete(pick);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Monitor: everything is sampled on the rising edge that ends cycle `cycle`
  // ---------------------------------------------------------------------------------------------

  always @(posedge clk) begin
    bit proto;
    bit ue_now;
    if (rst_n) begin
      if (!dir_ing_init_done) begin
        sweep_cycles++;
        check(!dir_res_valid && !dir_trk_req_ready, "activity during the init sweep");
      end

      ue_now = 1'b0;
      if (dir_ras_err.hit[ERR_DIR_UE]) begin
        ue_count++;
        ue_now = 1'b1;
        apply_ue(dir_ras_err.line_addr);
      end
      if (dir_ras_err.hit[ERR_DIR_CE]) begin
        ce_count++;
        apply_ce(dir_ras_err.line_addr);
      end
      check(
          (dir_ras_err.hit & ~((8'(1) << ERR_DIR_UE) | (8'(1) << ERR_DIR_CE)
            | (8'(1) << ERR_PROTO))) == '0,
          "error class outside the directory's own");

      proto = 1'b0;
      if (dir_res_valid) begin
        result_count++;
        void'(check_result(dir_res, ue_now, proto));
        check(
            !(dir_ras_err.hit[ERR_DIR_UE] || dir_ras_err.hit[ERR_DIR_CE]
              || dir_ras_err.hit[ERR_PROTO]) || (dir_ras_err.line_addr == dir_res.line_addr
              && dir_ras_err.agent == dir_res.req_agent),
            "error event names the lookup");
      end
      if (dir_ras_err.hit[ERR_PROTO] != proto) begin
        check(1'b0, $sformatf(
              "protocol error flag %0d, expected %0d", dir_ras_err.hit[ERR_PROTO], proto));
      end

      if (dir_perf[PERF_DIR_HIT] != (dir_res_valid && dir_res.hit)
          || dir_perf[PERF_DIR_MISS] != (dir_res_valid && !dir_res.hit)) begin
        check(1'b0, "hit and miss events do not follow the results");
      end
      if (dir_perf[PERF_DIR_PARK]) begin
        park_count++;
      end

      monitor_evictions();

      if (dir_park_ras_err.hit != '0) begin
        park_err_count++;
        park_err_last = dir_park_ras_err;
      end
      if (dir_trk_reissue_valid) begin
        check(open_valid[dir_trk_reissue_id] && !(dir_res_valid
              && dir_res.trk_id == dir_trk_reissue_id),
              $sformatf("entry %0d issued again without an open lookup", dir_trk_reissue_id));
        reissue_count++;
        reissue_last = dir_trk_reissue_id;
        drv_q.push_back(open_lookup[dir_trk_reissue_id]);
      end

      if (trk_dir_cmpl_valid) begin
        foreach (busy_hist[index]) begin
          if ((busy_hist[index].trk_id == trk_dir_cmpl_id) && (busy_hist[index].cmpl < 0)) begin
            busy_hist[index].cmpl = cycle;
          end
        end
        line_open.delete(open_lookup[trk_dir_cmpl_id].line_addr);
        trk_used[trk_dir_cmpl_id] = 1'b0;
      end
      while ((busy_hist.size() > 0) && (busy_hist[0].cmpl >= 0) && (busy_hist[0].cmpl + 8 < cycle)) begin
        void'(busy_hist.pop_front());
      end

      if (trk_dir_req_valid && dir_trk_req_ready) begin
        open_valid[trk_dir_req.trk_id]  = 1'b1;
        open_lookup[trk_dir_req.trk_id] = trk_dir_req;
        open_accept[trk_dir_req.trk_id] = cycle;
        accept_count++;
        if (first_accept < 0) begin
          first_accept = cycle;
        end
        void'(drv_q.pop_front());
      end
    end
    cycle++;
  end

  // ---------------------------------------------------------------------------------------------
  // Test helpers, all called just after a rising edge
  // ---------------------------------------------------------------------------------------------

  task automatic tick(input int unsigned count = 1);
    repeat (count) @(posedge clk);
    #1;
  endtask

  // Inputs of the cycle are driven and settled just after the falling edge
  task automatic sample_point();
    @(negedge clk);
    #1;
  endtask

  function automatic int alloc_trk();
    for (int unsigned id = 0; id < TRK_ENTRIES; id++) begin
      if (!trk_used[id]) begin
        trk_used[id] = 1'b1;
        return id;
      end
    end
    return -1;
  endfunction

  function automatic int issue(input line_addr_t line, input agent_id_t agent,
                               input req_opcode_e opcode);
    int id;
    id = alloc_trk();
    if (id < 0) begin
      return -1;
    end
    line_open[line] = 1'b1;
    drv_q.push_back('{trk_id: trk_id_t'(id), opcode: opcode, req_agent: agent,
                    req_txn: agent_txn_t'($urandom), line_addr: line});
    return id;
  endfunction

  function automatic req_opcode_e random_read();
    return ($urandom_range(1, 0) == 1) ? REQ_READ_UNIQUE : REQ_READ_SHARED;
  endfunction

  function automatic int unsigned open_count();
    int unsigned count = 0;
    for (int unsigned id = 0; id < TRK_ENTRIES; id++) begin
      count += open_valid[id];
    end
    return count;
  endfunction

  function automatic void send_cmpl(input int id, input longint due);
    cmpl_q.push_back('{trk_id: trk_id_t'(id), due: due});
  endfunction

  // Wait until everything issued has committed (parked lookups excepted) and completed
  task automatic settle(input int unsigned parked = 0, input int unsigned limit = 5000);
    int unsigned waited = 0;
    while (((drv_q.size() > 0) || (open_count() > parked) || (auto_cmpl && cmpl_q.size() > 0)
            || (!snoop_hold && (evc_recs.size() > 0))) && (waited < limit)) begin
      tick();
      waited++;
    end
    check(waited < limit, $sformatf("pipeline did not settle, %0d lookups open", open_count()));
    tick(12);
  endtask

  // Random contents in every row, as a RAM powers up
  task automatic randomize_ram();
    for (int unsigned set = 0; set < SF_SETS; set++) begin
      logic [SF_ROW_W-1:0] data;
      for (int unsigned word = 0; word < SF_ROW_W / 32; word++) begin
        data[word*32+:32] = $urandom;
      end
      ram_write(sf_set_t'(set), data);
    end
  endtask

  // Out of reset, then wait for the init sweep and check its length
  task automatic release_reset();
    sweep_cycles = 0;
    rst_n = 1'b1;
    reset_release = cycle;
    while (!dir_ing_init_done) begin
      tick();
    end
    check(sweep_cycles == SweepCycles, $sformatf("init sweep took %0d cycles", sweep_cycles));
  endtask

  task automatic do_reset(input bit random_ram);
    @(negedge clk);
    rst_n = 1'b0;
    cfg   = '0;
    clear_model();
    repeat (3) @(negedge clk);
    if (random_ram) begin
      randomize_ram();
    end
    release_reset();
  endtask

  // Rows of every set the reference knows, compared after the write queue has drained
  task automatic scan_ram();
    foreach (ref_sets[set]) begin
      logic [SF_ROW_W-1:0] row;
      bit ok;
      row = ram_read(set);
      ok  = (row[SF_ROW_W-1:SF_ROW_USED_W] == '0) && (row[DegradedBit] == ref_sets[set].degraded);
      for (int unsigned way = 0; way < SF_WAYS; way++) begin
        sf_entry_t expect_entry;
        expect_entry = '0;
        if (ref_sets[set].valid[way]) begin
          line_addr_t line;
          line = ref_sets[set].line[way];
          expect_entry = '{
              tag: tb_tag_of(line),
              state: ref_dir[line].state,
              vec: ref_dir[line].vec
          };
        end
        if (row[way*SF_ENTRY_W+:SF_ENTRY_DATA_W] != expect_entry) begin
          ok = 1'b0;
          $display("  set %h way %0d holds %h, expected %h", set, way,
                   row[way*SF_ENTRY_W+:SF_ENTRY_DATA_W], expect_entry);
        end
      end
      check(ok, $sformatf("RAM row of set %h", set));
    end
  endtask

  // Lines that fill one set, each installed by its own lookup
  function automatic void make_set_lines(input sf_set_t set, input int unsigned count,
                                         ref line_addr_t lines[$]);
    lines.delete();
    for (int unsigned index = 0; index < count; index++) begin
      lines.push_back(make_line(set, sf_tag_t'({$urandom, index[3:0]})));
    end
  endfunction

  // Every way of a random set installed by a read of its own agent, with extra lines of the set
  // made for the lookups that follow. The tracker entries are kept for later completions.
  task automatic install_set(output sf_set_t set, ref line_addr_t lines[$], output int ids[SF_WAYS],
                             input int unsigned extra, input req_opcode_e opcode);
    set = sf_set_t'($urandom);
    make_set_lines(set, SF_WAYS + extra, lines);
    for (int unsigned index = 0; index < SF_WAYS; index++) begin
      ids[index] = issue(lines[index], agent_id_t'(index), opcode);
    end
    settle();
  endtask

  // Flip bits of a row as it sits in the RAM
  task automatic flip_ram(input sf_set_t set, input int unsigned first, input int unsigned second);
    logic [SF_ROW_W-1:0] row;
    row = ram_read(set);
    row[first] = ~row[first];
    if (second != first) begin
      row[second] = ~row[second];
    end
    ram_write(set, row);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------------

  // Random initial RAM, sweep length, and a request waiting from the first cycle after reset
  task automatic test_init();
    line_addr_t line;
    int id;
    $display("test_init");
    @(negedge clk);
    rst_n = 1'b0;
    clear_model();
    repeat (2) @(negedge clk);
    randomize_ram();
    line = make_line(sf_set_t'($urandom), sf_tag_t'($urandom));
    id   = issue(line, 5'd3, REQ_READ_UNIQUE);
    release_reset();
    begin
      bit all_zero = 1'b1;
      for (int unsigned set = 0; set < SF_SETS; set++) begin
        if (ram_read(sf_set_t'(set)) != '0) begin
          all_zero = 1'b0;
        end
      end
      check(all_zero, "every row invalid after the sweep");
    end
    settle();
    check(first_accept == reset_release + SweepCycles, $sformatf(
          "first lookup taken in cycle %0d after reset, expected %0d",
          first_accept - reset_release,
          SweepCycles
          ));
    check(ref_dir.exists(line) && ref_dir[line].vec[3], "first lookup installed");
    scan_ram();
  endtask

  // A row drains while the next lookup of its set is in D1
  task automatic test_drain_in_d1();
    sf_set_t    set;
    sf_set_t    others [4];
    line_addr_t line_a;
    line_addr_t line_b;
    int         id;
    bit         seen;
    $display("test_drain_in_d1");
    do_reset(1'b0);
    set = sf_set_t'($urandom);
    for (int unsigned index = 0; index < 4; index++) begin
      others[index] = {8'(set[10:3] + 8'(index) + 8'd1), set[2:0]};
    end
    line_a = make_line(set, sf_tag_t'($urandom));
    line_b = make_line(set, sf_tag_t'($urandom));
    id = issue(line_a, 5'd1, REQ_READ_SHARED);
    for (int unsigned index = 0; index < 4; index++) begin
      id = issue(make_line(others[index], sf_tag_t'($urandom)), 5'd2, REQ_READ_SHARED);
    end
    id   = issue(line_b, 5'd4, REQ_READ_UNIQUE);
    seen = 1'b0;
    for (int unsigned wait_cycle = 0; wait_cycle < 20; wait_cycle++) begin
      sample_point();
      if (u_dut.wq_drain_valid && (u_dut.wq_drain_bank == set[2:0])
          && (u_dut.wq_drain_row == set[10:3]) && u_dut.valid_d1
          && (u_dut.lookup_d1.line_addr == line_b)) begin
        seen = 1'b1;
      end
    end
    check(seen, "row of the set drained while the next lookup of the set was in D1");
    settle();
    id = issue(line_a, 5'd6, REQ_READ_SHARED);
    settle();
    check(ref_dir.exists(line_a) && ref_dir[line_a].vec[6], "first line kept its way");
    scan_ram();
  endtask

  // The lookup ahead takes the last non-busy way in D3 while the miss behind is in D1 or D2
  task automatic test_busy_in_flight(input int unsigned gap);
    sf_set_t    set;
    line_addr_t lines     [      $];
    line_addr_t extra;
    int         ids       [SF_WAYS];
    int         id;
    bit         seen;
    bit         victim_ok;
    $display("test_busy_in_flight gap %0d", gap);
    do_reset(1'b0);
    auto_cmpl = 1'b0;
    install_set(set, lines, ids, 0, REQ_READ_SHARED);
    // Complete one, so exactly one way of the set is not busy
    send_cmpl(ids[7], cycle);
    tick(4);
    id = issue(lines[7], 5'd9, REQ_READ_UNIQUE);
    for (int unsigned index = 0; index < gap; index++) begin
      id = issue(make_line(set ^ 11'h010, sf_tag_t'($urandom)), 5'd1, REQ_READ_SHARED);
    end
    extra = make_line(set, sf_tag_t'($urandom));
    id = issue(extra, 5'd2, REQ_READ_SHARED);
    seen = 1'b0;
    victim_ok = 1'b1;
    for (int unsigned wait_cycle = 0; wait_cycle < 20; wait_cycle++) begin
      sample_point();
      if (u_dut.valid_d2 && (u_dut.lookup_d2.line_addr == extra)) begin
        seen = 1'b1;
        victim_ok = !u_dut.victim_valid_d2;
      end
    end
    check(seen && victim_ok, "no victim while every way of the set is busy");
    check(park_count == 1, $sformatf("miss in a busy full set parked %0d times", park_count));
    auto_cmpl = 1'b1;
  endtask

  // Single-bit errors placed in the RAM are corrected, rewritten and logged
  task automatic test_ce();
    sf_set_t    set;
    line_addr_t lines[$];
    int         id;
    $display("test_ce");
    do_reset(1'b0);
    set = sf_set_t'($urandom);
    make_set_lines(set, 4, lines);
    foreach (lines[index]) begin
      id = issue(lines[index], agent_id_t'(index), REQ_READ_SHARED);
    end
    settle();

    // Data bit of way 1, then a check bit of way 2, then the row metadata
    for (int unsigned round = 0; round < 3; round++) begin
      int unsigned position;
      position = (round == 0) ? SF_ENTRY_W + 5 : (round == 1) ? 2 * SF_ENTRY_W + SF_ENTRY_DATA_W + 2
          : MetaLsb + 3;
      flip_ram(set, position, position);
      ce_plant[set] = 1'b1;
      id = issue(lines[round], agent_id_t'(8 + round), REQ_READ_SHARED);
      settle();
      check(!ce_plant.exists(set), "single-bit error reported");
      scan_ram();
    end

    // The rewritten row reads back clean
    id = issue(lines[3], 5'd12, REQ_READ_SHARED);
    settle();
    check(ce_count == 3, $sformatf("%0d single-bit errors logged, expected 3", ce_count));
  endtask

  // A parking lookup still rewrites a row it found with a single-bit error
  task automatic test_ce_on_park();
    sf_set_t    set;
    line_addr_t lines[$];
    int         id;
    $display("test_ce_on_park");
    held_limit = 0;
    do_reset(1'b0);
    set = sf_set_t'($urandom);
    make_set_lines(set, SF_WAYS + 1, lines);
    for (int unsigned index = 0; index < SF_WAYS; index++) begin
      id = issue(lines[index], agent_id_t'(index), REQ_READ_SHARED);
    end
    settle();
    flip_ram(set, 4 * SF_ENTRY_W + 9, 4 * SF_ENTRY_W + 9);
    ce_plant[set] = 1'b1;
    id = issue(lines[SF_WAYS], 5'd13, REQ_READ_SHARED);
    settle(1);
    check(park_count == 1 && !ce_plant.exists(set), "parked lookup logged the error");
    scan_ram();
    held_limit = EVC_HELD;
  endtask

  // Double-bit errors: holders unknown, the way lost, the set degraded
  task automatic test_ue();
    sf_set_t    set;
    sf_set_t    meta_set;
    line_addr_t lines     [$];
    line_addr_t meta_lines[$];
    int         id;
    $display("test_ue");
    do_reset(1'b0);
    set = sf_set_t'($urandom);
    meta_set = set ^ 11'h100;
    make_set_lines(set, 4, lines);
    make_set_lines(meta_set, 2, meta_lines);
    foreach (lines[index]) begin
      id = issue(lines[index], agent_id_t'(index), REQ_READ_UNIQUE);
    end
    foreach (meta_lines[index]) begin
      id = issue(meta_lines[index], agent_id_t'(index), REQ_READ_SHARED);
    end
    settle();

    // Way 2 of the set: a lookup hitting a good way keeps its holders
    flip_ram(set, 2 * SF_ENTRY_W + 3, 2 * SF_ENTRY_W + 30);
    ue_plant[set] = 2;
    id = issue(lines[0], 5'd7, REQ_READ_SHARED);
    settle();
    check(ue_count == 1 && !ue_plant.exists(set), "double-bit error reported");
    scan_ram();

    // The lost line misses in a degraded set, a line that is still listed hits normally
    id = issue(lines[2], 5'd8, REQ_READ_SHARED);
    settle();
    id = issue(lines[1], 5'd9, REQ_READ_SHARED);
    settle();
    scan_ram();

    // Row metadata
    flip_ram(meta_set, MetaLsb + 1, MetaLsb + 6);
    ue_plant[meta_set] = SF_WAYS;
    id = issue(meta_lines[1], 5'd10, REQ_READ_UNIQUE);
    settle();
    check(ue_count == 2, "metadata double-bit error reported");
    scan_ram();
  endtask

  // Register injection flips bits of the next row written, in the entry of the line whose
  // lookup writes it
  task automatic test_inject();
    sf_set_t    set;
    line_addr_t lines[$];
    int         id;
    $display("test_inject");
    do_reset(1'b0);
    set = sf_set_t'($urandom);
    make_set_lines(set, 3, lines);
    foreach (lines[index]) begin
      id = issue(lines[index], agent_id_t'(index), REQ_READ_SHARED);
    end
    settle();

    @(negedge clk);
    cfg.inject_ce = 1'b1;
    @(negedge clk);
    cfg.inject_ce = 1'b0;
    tick();
    id = issue(lines[1], 5'd5, REQ_READ_SHARED);
    settle();
    ce_plant[set] = 1'b1;
    id = issue(lines[2], 5'd6, REQ_READ_SHARED);
    settle();
    check(ce_count == 1 && !ce_plant.exists(set), "injected single-bit error found");

    @(negedge clk);
    cfg.inject_ue = 1'b1;
    @(negedge clk);
    cfg.inject_ue = 1'b0;
    tick();
    id = issue(lines[2], 5'd7, REQ_READ_SHARED);
    settle();
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      if (ref_sets[set].valid[way] && ref_sets[set].line[way] == lines[2]) ue_plant[set] = way;
    end
    check(ue_plant.exists(set), "injected line not in the reference set");
    id = issue(lines[1], 5'd8, REQ_READ_SHARED);
    settle();
    check(ue_count == 1 && !ue_plant.exists(set), "injected double-bit error found");
    scan_ram();
  endtask

  // Parking, parking behind, and replay on a completion in the set
  task automatic test_park();
    sf_set_t    set;
    line_addr_t lines[      $];
    int         ids  [SF_WAYS];
    int         id;
    $display("test_park");
    held_limit = 0;
    do_reset(1'b0);
    auto_cmpl = 1'b0;
    install_set(set, lines, ids, 2, REQ_READ_SHARED);
    id = issue(lines[SF_WAYS], 5'd1, REQ_READ_SHARED);
    tick(10);
    id = issue(lines[SF_WAYS+1], 5'd2, REQ_READ_SHARED);
    tick(10);
    check(park_count == 2, $sformatf("two misses in a full set parked %0d times", park_count));

    // Only the older one is woken and replays
    send_cmpl(ids[0], cycle);
    tick(20);
    check(park_count == 3, $sformatf("completion replayed %0d lookups", park_count - 2));

    // A hit in the set still goes through
    send_cmpl(ids[5], cycle);
    tick(20);
    id = issue(lines[5], 5'd3, REQ_READ_UNIQUE);
    settle(2);
    check(park_count == 4 && open_count() == 2, "hit passed the parked lookups");
    auto_cmpl  = 1'b1;
    held_limit = EVC_HELD;
  endtask

  // A completion while the parking lookup is in D0 to D3 or later is never lost
  task automatic test_wake_window(input int unsigned offset);
    sf_set_t    set;
    line_addr_t lines [      $];
    int         ids   [SF_WAYS];
    int         id;
    longint     start;
    $display("test_wake_window offset %0d", offset);
    held_limit = 0;
    do_reset(1'b0);
    auto_cmpl = 1'b0;
    install_set(set, lines, ids, 1, REQ_READ_SHARED);
    start = cycle;
    id = issue(lines[SF_WAYS], 5'd4, REQ_READ_SHARED);
    send_cmpl(ids[3], start + offset);
    tick(20);
    check(open_accept[id] == start, "parking lookup taken at once");
    // Seen before its busy compare, the completion needs no wake-up; any later one replays it
    check(park_count == ((offset == 0) ? 1 : 2), $sformatf(
          "completion %0d cycles after D0 gave %0d parks", offset, park_count));
    auto_cmpl  = 1'b1;
    held_limit = EVC_HELD;
  endtask

  // Flips a run of adjacent columns of a stored park table row. The row must pass the package's
  // group check before and fail it after.
  task automatic flip_park_row(input int entry, input int first, input int width);
    logic [RF_ROW_W-1:0] row;
    row = u_dut.u_park.u_rf.mem_q[entry];
    check(rf_group_parity(row) == '0, $sformatf("park row %0d stored with even groups", entry));
    for (int column = first; column < first + width; column++) begin
      row[column] = !row[column];
    end
    check(rf_group_parity(row) != '0, $sformatf(
          "%0d flipped bits from column %0d fail the group check", width, first));
    u_dut.u_park.u_rf.mem_q[entry] = row;
  endtask

  // A way freed by an uncorrectable error goes to the oldest parked lookup, then the next wakes
  // Park table parity, expected from the interface specification: a replay whose row fails its
  // check is dropped, logged as ERR_DIR_CE with its tracker entry in the line field and agent
  // 31, and the tracker's copy of the request is looked up again as a new head. Here it parks
  // behind the next lookup of the set, and both are served once evictions may start.
  // Without injection, a run of adjacent columns of the first lookup's row is flipped.
  task automatic test_park_error(input bit injected, input int flip_first = 3,
                                 input int flip_width = 2);
    sf_set_t    set;
    line_addr_t lines[$];
    int         ids  [SF_WAYS];
    int         first;
    int         second;
    int         errs;
    int         reissues;
    if (injected) begin
      $display("test_park_error injected");
    end else begin
      $display("test_park_error, %0d adjacent bits from %0d", flip_width, flip_first);
    end
    held_limit = 0;
    do_reset(1'b0);
    auto_cmpl = 1'b0;
    install_set(set, lines, ids, 2, REQ_READ_SHARED);
    errs = park_err_count;
    reissues = reissue_count;
    if (injected) begin
      @(negedge clk);
      cfg.inject_park = 1'b1;
      @(negedge clk);
      cfg.inject_park = 1'b0;
    end
    first = issue(lines[SF_WAYS], 5'd1, REQ_READ_SHARED);
    tick(10);
    second = issue(lines[SF_WAYS+1], 5'd2, REQ_READ_UNIQUE);
    tick(10);
    check(park_count == 2, "both misses parked");
    if (!injected) begin
      flip_park_row(first, flip_first, flip_width);
    end
    check(park_err_count == errs && reissue_count == reissues, "no error before the replay");

    send_cmpl(ids[0], cycle);
    tick(30);
    check(park_err_count == errs + 1 && park_err_last.hit == (8'(1) << ERR_DIR_CE)
          && park_err_last.line_addr == LINE_ADDR_W'(first) && park_err_last.agent == HOME_ID,
          $sformatf("one ERR_DIR_CE naming entry %0d, got %0d, line %h", first,
                    park_err_count - errs, park_err_last.line_addr));
    check(reissue_count == reissues + 1 && reissue_last == trk_id_t'(first),
          "the dropped lookup is issued again");
    check(open_valid[first] && open_valid[second], "both lookups still wait for a way");

    auto_cmpl  = 1'b1;
    held_limit = EVC_HELD;
    settle();
    check(!open_valid[first] && !open_valid[second], "both lookups served");
    check(park_err_count == errs + 1 && reissue_count == reissues + 1, "one error only");
    scan_ram();
  endtask

  task automatic test_park_release();
    sf_set_t    set;
    line_addr_t lines  [      $];
    int         ids    [SF_WAYS];
    int         first;
    int         second;
    int         id;
    $display("test_park_release");
    held_limit = 0;
    do_reset(1'b0);
    install_set(set, lines, ids, 2, REQ_READ_SHARED);
    first = issue(lines[SF_WAYS], 5'd1, REQ_READ_SHARED);
    tick(8);
    second = issue(lines[SF_WAYS+1], 5'd2, REQ_READ_UNIQUE);
    tick(10);
    check(park_count == 2, "both parked");

    // No completions from here, so only the commit of the first can wake the second
    auto_cmpl = 1'b0;
    flip_ram(set, 5 * SF_ENTRY_W + 1, 5 * SF_ENTRY_W + 2);
    ue_plant[set] = 5;
    id = issue(lines[3], 5'd3, REQ_READ_SHARED);
    tick(30);
    check(!open_valid[first], "oldest parked lookup took the freed way");
    check(open_valid[second] && park_count == 3, $sformatf(
          "next parked lookup woke and parked again (open %0d, %0d parks)",
          open_valid[second],
          park_count
          ));
    settle(1);
    scan_ram();
    auto_cmpl  = 1'b1;
    held_limit = EVC_HELD;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Eviction tests
  // ---------------------------------------------------------------------------------------------

  // Twelve lines of a set installed and completed, so the set is full and nothing is busy
  task automatic fill_set(input sf_set_t set, ref line_addr_t lines[$], input bit complete);
    int id;
    bit keep;
    keep = auto_cmpl;
    auto_cmpl = complete;
    make_set_lines(set, SF_WAYS, lines);
    foreach (lines[index]) begin
      id = issue(lines[index], agent_id_t'(index), random_read());
    end
    settle();
    auto_cmpl = keep;
  endtask

  function automatic int find_open(input line_addr_t line);
    for (int unsigned id = 0; id < TRK_ENTRIES; id++) begin
      if (open_valid[id] && (open_lookup[id].line_addr == line)) begin
        return id;
      end
    end
    return -1;
  endfunction

  // Misses in full sets: every answer and write-back path, then all evictions released
  task automatic test_evict_basic();
    sf_set_t    set;
    line_addr_t lines[$];
    int         id;
    $display("test_evict_basic");
    do_reset(1'b0);
    dirty_percent = 50;
    set = sf_set_t'($urandom);
    fill_set(set, lines, 1'b1);
    for (int unsigned round = 0; round < 30; round++) begin
      id = issue(make_line(set, sf_tag_t'($urandom)), agent_id_t'($urandom_range(15, 0)),
                 random_read());
      settle();
    end
    check(evict_count == 30, $sformatf("30 misses in a full set made %0d evictions", evict_count));
    check(evc_done_count == 30 && evc_rel_count == 30, $sformatf(
          "%0d evictions done and %0d released, expected 30", evc_done_count, evc_rel_count));
    check(park_count == 0, "no miss parked with eviction resources free");
    check(u_evict.free_cnt_q == EVC_CNT_W'(EVICT_SLOTS), "every eviction slot free again");
    scan_ram();
  endtask

  // No held tracker entry, then no eviction slot: the miss parks until the resource frees
  task automatic test_evict_reservation();
    sf_set_t    sets [$];
    line_addr_t lines[$];
    line_addr_t miss;
    int         id;
    longint     start;
    $display("test_evict_reservation");
    held_limit = 0;
    do_reset(1'b0);
    sets.push_back(sf_set_t'($urandom));
    fill_set(sets[0], lines, 1'b1);
    miss = make_line(sets[0], sf_tag_t'($urandom));
    id = issue(miss, 5'd3, REQ_READ_SHARED);
    tick(30);
    check(park_count == 1 && open_valid[id], "miss parked with no held tracker entry");
    check(evict_count == 0, "no eviction without a held tracker entry");
    held_limit = 1;
    tick(30);
    check(!open_valid[id] && evict_count == 1, "miss replayed and evicted once an entry was held");
    settle();

    // Sixteen evictions waiting for their answers fill every slot
    held_limit  = EVC_HELD;
    snoop_hold  = 1'b1;
    park_count  = 0;
    evict_count = 0;
    for (int unsigned index = 1; index < 5; index++) begin
      sets.push_back(sets[0] ^ sf_set_t'(index * 16));
      fill_set(sets[index], lines, 1'b1);
    end
    for (int unsigned index = 0; index < EVICT_SLOTS; index++) begin
      id = issue(make_line(sets[index % 4], sf_tag_t'($urandom)), agent_id_t'(index % 16),
                 REQ_READ_UNIQUE);
    end
    tick(40);
    check(evict_count == EVICT_SLOTS && u_evict.free_cnt_q == 0, $sformatf(
          "%0d evictions in flight, expected %0d", evict_count, EVICT_SLOTS));
    miss = make_line(sets[4], sf_tag_t'($urandom));
    id = issue(miss, 5'd7, REQ_READ_SHARED);
    tick(30);
    check(open_valid[id] && park_count == 1, "miss parked with every eviction slot in use");
    start = cycle;
    snoop_hold = 1'b0;
    while (open_valid[id] && (cycle < start + 200)) begin
      tick();
    end
    check(!open_valid[id] && evict_count == EVICT_SLOTS + 1,
          "miss evicted once a slot was released");
    settle();
    check(evc_rel_count == evict_count + 1, "every eviction released");
    scan_ram();
  endtask

  // The lookup of the victim line is in D1 or D2 when the eviction is created at D3
  task automatic test_evict_compare(input int unsigned gap);
    sf_set_t    set;
    line_addr_t lines [$];
    line_addr_t victim;
    line_addr_t miss;
    int         ids   [SF_WAYS];
    int         id;
    int         victim_id;
    bit         seen;
    $display("test_evict_compare gap %0d", gap);
    do_reset(1'b0);
    auto_cmpl = 1'b0;
    snoop_delay_min = 20;
    snoop_delay_max = 30;
    install_set(set, lines, ids, 0, REQ_READ_UNIQUE);
    // Only the way of line 4 is not busy, so it is the victim
    victim = lines[4];
    send_cmpl(ids[4], cycle);
    tick(4);
    miss = make_line(set, sf_tag_t'($urandom));
    id = issue(miss, 5'd9, REQ_READ_SHARED);
    for (int unsigned index = 0; index < gap; index++) begin
      id = issue(make_line(set ^ 11'h020, sf_tag_t'($urandom)), 5'd1, REQ_READ_SHARED);
    end
    victim_id = issue(victim, 5'd10, REQ_READ_SHARED);
    seen = 1'b0;
    for (int unsigned wait_cycle = 0; wait_cycle < 12; wait_cycle++) begin
      sample_point();
      if (dir_trk_evc_valid && (dir_trk_evc.line_addr == victim)) begin
        seen = (gap == 0) ? (u_dut.valid_d2 && (u_dut.lookup_d2.line_addr == victim))
            : (u_dut.valid_d1 && (u_dut.lookup_d1.line_addr == victim));
      end
    end
    check(seen, $sformatf("victim line in D%0d when its eviction was created", 2 - gap));
    tick(10);
    check(open_valid[victim_id] && park_count == 1, "lookup of the victim line parked");
    check(parked_on_evc.size() == 1 && parked_on_evc[0] == victim,
          "parked lookup dropped its speculative read");
    auto_cmpl = 1'b1;
    for (int unsigned index = 0; index < SF_WAYS; index++) begin
      if (index != 4) begin
        send_cmpl(ids[index], cycle + 1);
      end
    end
    settle();
    check(!open_valid[victim_id] && ref_dir.exists(victim), "victim line served after its eviction");
    snoop_delay_min = 2;
    snoop_delay_max = 12;
    scan_ram();
  endtask

  // The eviction a lookup parks on completes while the lookup is anywhere from D0 to parked
  task automatic test_evict_wake_window(input int unsigned delay);
    sf_set_t    set;
    line_addr_t lines[$];
    line_addr_t victim;
    int         ids  [SF_WAYS];
    int         id;
    int         victim_id;
    longint     start;
    $display("test_evict_wake_window answer after %0d", delay);
    do_reset(1'b0);
    auto_cmpl = 1'b0;
    snoop_delay_min = delay;
    snoop_delay_max = delay;
    dirty_percent = 0;
    install_set(set, lines, ids, 0, REQ_READ_UNIQUE);
    victim = lines[7];
    send_cmpl(ids[7], cycle);
    tick(4);
    // The miss completes soon after it commits, so the victim line finds a way on its replay
    auto_cmpl = 1'b1;
    cmpl_delay_max = 2;
    id = issue(make_line(set, sf_tag_t'($urandom)), 5'd9, REQ_READ_SHARED);
    tick(3);
    victim_id = issue(victim, 5'd10, REQ_READ_SHARED);
    start = cycle;
    while (open_valid[victim_id] || (drv_q.size() > 0)) begin
      if (cycle > start + 60) begin
        break;
      end
      tick();
    end
    check(!open_valid[victim_id], $sformatf(
          "lookup of the victim line lost its wake-up (answer after %0d cycles)", delay));
    cmpl_delay_max = 20;
    for (int unsigned index = 0; index < SF_WAYS; index++) begin
      if (index != 7) begin
        send_cmpl(ids[index], cycle + 1);
      end
    end
    settle();
    snoop_delay_min = 2;
    snoop_delay_max = 12;
    dirty_percent = 50;
  endtask

  // Parked misses keep their order while new misses and hits to their set arrive every cycle
  task automatic test_park_starvation();
    sf_set_t     set;
    line_addr_t  lines   [$];
    int          ids     [SF_WAYS];
    int          id;
    int          order   [$];
    int unsigned issued;
    int unsigned committed;
    longint      last_accept;
    $display("test_park_starvation");
    do_reset(1'b0);
    auto_cmpl = 1'b0;
    install_set(set, lines, ids, 0, REQ_READ_SHARED);
    auto_cmpl = 1'b1;
    cmpl_delay_max = 40;
    order_watch = 1'b1;
    order_set = set;
    order_last_accept = -1;
    miss_order_ok = 1'b1;
    for (int unsigned index = 0; index < 4; index++) begin
      order.push_back(issue(make_line(set, sf_tag_t'($urandom)), agent_id_t'(index), REQ_READ_UNIQUE));
    end
    tick(10);
    check(park_count == 4, $sformatf("four misses in a busy set parked %0d times", park_count));

    // New misses every other cycle and the busy ways freed one at a time
    issued = 0;
    for (int unsigned step = 0; step < 240; step++) begin
      if ((step % 20 == 0) && (step / 20 < SF_WAYS)) begin
        send_cmpl(ids[step/20], cycle);
      end
      if ((drv_q.size() == 0) && (step % 2 == 0)) begin
        id = issue(make_line(set, sf_tag_t'($urandom)), agent_id_t'(step % 16), random_read());
        if (id >= 0) begin
          order.push_back(id);
          issued++;
        end
      end
      tick();
    end
    settle();
    committed = 0;
    last_accept = -1;
    foreach (order[index]) begin
      committed += !open_valid[order[index]];
    end
    check(committed == order.size(), $sformatf(
          "%0d of %0d misses to the set committed", committed, order.size()));
    check(miss_order_ok, "misses of a set with parked lookups committed out of arrival order");
    order_watch = 1'b0;
    cmpl_delay_max = 20;
    scan_ram();
  endtask

  // Two sets each with a parked miss, their busy ways freed in consecutive cycles: the second
  // wake-up arrives while the first head loads into the replay register
  task automatic test_wake_two_sets();
    sf_set_t    sets [2];
    line_addr_t lines[$];
    int         ids  [2][SF_WAYS];
    int         parked[2];
    longint     start;
    $display("test_wake_two_sets");
    do_reset(1'b0);
    auto_cmpl = 1'b0;
    sets[0] = sf_set_t'($urandom);
    sets[1] = sets[0] ^ 11'h041;
    for (int unsigned index = 0; index < 2; index++) begin
      make_set_lines(sets[index], SF_WAYS, lines);
      foreach (lines[way]) begin
        ids[index][way] = issue(lines[way], agent_id_t'(way), REQ_READ_SHARED);
      end
    end
    settle();
    for (int unsigned index = 0; index < 2; index++) begin
      parked[index] = issue(make_line(sets[index], sf_tag_t'($urandom)), 5'd5, REQ_READ_SHARED);
    end
    tick(10);
    check(park_count == 2, "a miss parked in each busy set");
    start = cycle;
    send_cmpl(ids[0][2], start);
    send_cmpl(ids[1][9], start + 1);
    tick(40);
    check(!open_valid[parked[0]] && !open_valid[parked[1]], $sformatf(
          "parked misses woken in consecutive cycles committed (%0d, %0d)",
          !open_valid[parked[0]], !open_valid[parked[1]]));
    check(evict_count == 2, "each took the freed way by eviction");
    auto_cmpl = 1'b1;
    for (int unsigned index = 0; index < 2; index++) begin
      for (int unsigned way = 0; way < SF_WAYS; way++) begin
        if (!((index == 0 && way == 2) || (index == 1 && way == 9))) begin
          send_cmpl(ids[index][way], cycle + 1);
        end
      end
    end
    settle();
    scan_ram();
  endtask

  // A woken replay takes D0 in the first cycle no arriving lookup uses, or once it has waited
  // DIR_REPLAY_WAIT cycles. The lookups go to other sets one per cycle, and with gap above zero
  // every gap-th cycle is left free.
  task automatic test_replay_yield(input int unsigned gap);
    sf_set_t     set;
    sf_set_t     other;
    line_addr_t  lines   [$];
    int          ids     [SF_WAYS];
    int          parked;
    int unsigned refused;
    longint      shown;
    longint      due;
    longint      taken;
    $display("test_replay_yield gap %0d", gap);
    do_reset(1'b0);
    auto_cmpl = 1'b0;
    install_set(set, lines, ids, 0, REQ_READ_SHARED);
    parked = issue(make_line(set, sf_tag_t'($urandom)), 5'd5, REQ_READ_SHARED);
    tick(10);
    check(park_count == 1, "miss in a busy set parked");
    auto_cmpl = 1'b1;

    // Expected take: the first free cycle, or the first cycle D0 can take after the wait
    refused = 0;
    shown = -1;
    due = -1;
    taken = -1;
    for (int unsigned step = 0; step < DIR_REPLAY_WAIT + 40; step++) begin
      if (step == 4) begin
        send_cmpl(ids[3], cycle);
      end
      if ((drv_q.size() == 0) && !((gap != 0) && (step % gap == gap - 1))) begin
        do begin
          other = sf_set_t'($urandom);
        end while (other == set);
        void'(issue(make_line(other, sf_tag_t'($urandom)), agent_id_t'(step % 16), random_read()));
      end
      sample_point();
      if (u_dut.u_park.replay_valid && (shown < 0)) begin
        shown = cycle;
      end
      if ((shown >= 0) && (due < 0) && u_dut.can_take_d0
          && (!trk_dir_req_valid || (cycle >= shown + DIR_REPLAY_WAIT))) begin
        due = cycle;
      end
      if (u_dut.replay_take && (taken < 0)) begin
        taken = cycle;
      end
      if (trk_dir_req_valid && !dir_trk_req_ready && u_dut.can_take_d0) begin
        refused++;
      end
      tick();
    end
    $display("  replay shown in cycle %0d, taken %0d cycles later, %0d arriving lookups refused",
             shown, taken - shown, refused);
    check((shown >= 0) && (taken == due), $sformatf(
          "replay shown in cycle %0d taken in cycle %0d, expected %0d", shown, taken, due));
    check(refused == ((gap == 0) ? 1 : 0), $sformatf(
          "%0d arriving lookups refused by the replay", refused));
    if (gap == 0) begin
      check(taken - shown == DIR_REPLAY_WAIT, "replay waited its bound under a full stream");
    end else begin
      check((taken > shown) && (taken - shown < gap), "replay waited for the first free cycle");
    end
    settle();
    check(!open_valid[parked], "parked miss committed after its replay");
    scan_ram();
  endtask

  // One lookup a cycle, each a miss in a full set, so an eviction is created every cycle
  task automatic test_evict_rate(input int unsigned lookups);
    sf_set_t     sets [$];
    line_addr_t  lines[$];
    int unsigned issued;
    int unsigned accepted_before;
    int unsigned evicted_before;
    int unsigned run;
    int unsigned best_run;
    longint      start;
    real         rate;
    $display("test_evict_rate %0d lookups", lookups);
    do_reset(1'b0);
    snoop_delay_min = 1;
    snoop_delay_max = 4;
    wr_ready_percent = 100;
    cmpl_delay_max = 4;
    for (int unsigned index = 0; index < 16; index++) begin
      sets.push_back(sf_set_t'(index * 129 + 7));
      fill_set(sets[index], lines, 1'b1);
    end
    issued = 0;
    accepted_before = accept_count;
    evicted_before = evict_count;
    run = 0;
    best_run = 0;
    start = cycle;
    while (issued < lookups) begin
      while ((drv_q.size() < 2) && (issued < lookups)) begin
        if (issue(make_line(sets[issued%16], sf_tag_t'($urandom)), agent_id_t'(issued % 16),
                  random_read()) < 0) begin
          break;
        end
        issued++;
      end
      tick();
      run = dir_trk_evc_valid ? run + 1 : 0;
      best_run = (run > best_run) ? run : best_run;
    end
    while (drv_q.size() > 0) begin
      tick();
    end
    rate = real'(accept_count - accepted_before) / real'(cycle - start);
    $display("  %0d lookups and %0d evictions in %0d cycles, %.3f lookups per cycle, %0d evictions in consecutive cycles",
             accept_count - accepted_before, evict_count - evicted_before, cycle - start, rate,
             best_run);
    check(rate >= 0.9, $sformatf("lookup rate %.3f per cycle below 0.9 with evictions", rate));
    check(best_run >= 32, $sformatf("evictions created in at most %0d consecutive cycles", best_run));
    settle();
    snoop_delay_min = 2;
    snoop_delay_max = 12;
    wr_ready_percent = 70;
    cmpl_delay_max = 20;
  endtask

  // Random traffic over sets that overflow, with random answers, dirt and write backpressure
  task automatic test_random_evict(input int unsigned lookups, input int unsigned num_sets,
                                   input int unsigned lines_per_set);
    sf_set_t     sets[$];
    line_addr_t  pool[$];
    int unsigned issued;
    $display("test_random_evict %0d lookups over %0d sets of %0d lines", lookups, num_sets,
             lines_per_set);
    do_reset(1'b0);
    stall_random = 1'b1;
    for (int unsigned index = 0; index < num_sets; index++) begin
      line_addr_t lines[$];
      sets.push_back(sf_set_t'($urandom));
      if (index % 2 == 1) begin
        sets[index][2:0] = sets[0][2:0];
      end
      make_set_lines(sets[index], lines_per_set, lines);
      foreach (lines[line]) begin
        pool.push_back(lines[line]);
      end
    end
    issued = 0;
    while (issued < lookups) begin
      held_limit = ($urandom_range(99, 0) < 5) ? 0 : EVC_HELD;
      snoop_hold = ($urandom_range(99, 0) < 3);
      if ((drv_q.size() == 0) && ($urandom_range(99, 0) < 85)) begin
        line_addr_t choice;
        bit found;
        found = 1'b0;
        for (int unsigned attempt = 0; attempt < 16 && !found; attempt++) begin
          choice = pool[$urandom_range(pool.size()-1, 0)];
          found  = !line_open.exists(choice);
        end
        if (found && (issue(choice, agent_id_t'($urandom_range(15, 0)), random_read()) >= 0)) begin
          issued++;
        end
      end
      tick();
    end
    stall_random = 1'b0;
    held_limit = EVC_HELD;
    snoop_hold = 1'b0;
    settle();
    check(evict_count > 0 && evc_rel_count == evict_count, $sformatf(
          "%0d evictions, %0d released", evict_count, evc_rel_count));
    scan_ram();
  endtask

  // Random traffic over a few sets, biased to one set and one bank back to back
  task automatic test_random(input int unsigned lookups, input int unsigned num_sets);
    sf_set_t    sets[$];
    line_addr_t pool[$];
    sf_set_t    last_set;
    int unsigned issued;
    int unsigned parks_before;
    $display("test_random %0d lookups over %0d sets", lookups, num_sets);
    stall_random = 1'b1;
    sets.delete();
    do begin
      last_set = sf_set_t'($urandom);
    end while (ref_sets.exists(
        last_set
    ));
    sets.push_back(last_set);
    for (int unsigned index = 1; index < num_sets; index++) begin
      sf_set_t candidate;
      // Half of the sets share the first set's bank
      bit fresh;
      do begin
        candidate = sf_set_t'($urandom);
        if (index % 2 == 1) begin
          candidate[2:0] = sets[0][2:0];
        end
        fresh = !ref_sets.exists(candidate);
        foreach (sets[other]) begin
          fresh = fresh && (sets[other] != candidate);
        end
      end while (!fresh);
      sets.push_back(candidate);
    end
    pool.delete();
    foreach (sets[index]) begin
      line_addr_t lines[$];
      make_set_lines(sets[index], SF_WAYS, lines);
      foreach (lines[line]) begin
        pool.push_back(lines[line]);
      end
    end
    parks_before = park_count;
    issued = 0;
    last_set = sets[0];
    while (issued < lookups) begin
      if ((drv_q.size() == 0) && ($urandom_range(99, 0) < 85)) begin
        line_addr_t choice;
        bit found;
        found = 1'b0;
        // Prefer a free line of the last set, else any free line
        if ($urandom_range(1, 0) == 1) begin
          for (int unsigned attempt = 0; attempt < 8 && !found; attempt++) begin
            choice = pool[$urandom_range(pool.size()-1, 0)];
            found  = (tb_set_of(choice) == last_set) && !line_open.exists(choice);
          end
        end
        for (int unsigned attempt = 0; attempt < 16 && !found; attempt++) begin
          choice = pool[$urandom_range(pool.size()-1, 0)];
          found  = !line_open.exists(choice);
        end
        if (found) begin
          agent_id_t agent;
          agent = ($urandom_range(49, 0) == 0) ? agent_id_t'(16 + $urandom_range(1, 0)) :
              agent_id_t'($urandom_range(15, 0));
          if (issue(choice, agent, random_read()) >= 0) begin
            issued++;
            last_set = tb_set_of(choice);
          end
        end
      end
      tick();
    end
    stall_random = 1'b0;
    settle();
    check(park_count == parks_before, "no lookup parked in sets that never overflow");
    scan_ram();
  endtask

  // Lookup rate with a lookup offered every cycle to random sets
  task automatic test_rate(input int unsigned lookups, input bit one_bank);
    int unsigned issued;
    int unsigned accepted_before;
    longint      start;
    real         rate;
    $display("test_rate %0d lookups%s", lookups, one_bank ? " to one bank" : "");
    do_reset(1'b0);
    cmpl_delay_max = 10;
    issued = 0;
    accepted_before = accept_count;
    start = cycle;
    while (issued < lookups) begin
      while ((drv_q.size() < 2) && (issued < lookups)) begin
        sf_set_t set;
        set = sf_set_t'($urandom);
        if (one_bank) begin
          set[2:0] = 3'd5;
        end
        if (issue(
                make_line(
                    set, sf_tag_t'($urandom)
                ),
                agent_id_t'($urandom_range(
                    15, 0
                )),
                random_read()
            ) < 0) begin
          break;
        end
        issued++;
      end
      tick();
    end
    while (drv_q.size() > 0) begin
      tick();
    end
    rate = real'(accept_count - accepted_before) / real'(cycle - start);
    $display("  %0d lookups in %0d cycles, %.3f per cycle", accept_count - accepted_before,
             cycle - start, rate);
    if (!one_bank) begin
      check(rate >= 0.95, $sformatf("lookup rate %.3f per cycle below 0.95", rate));
    end
    settle();
    cmpl_delay_max = 20;
  endtask

  // Reset in the middle of random traffic, then traffic again
  task automatic test_reset_in_traffic();
    line_addr_t pool[$];
    $display("test_reset_in_traffic");
    do_reset(1'b0);
    make_set_lines(sf_set_t'($urandom), SF_WAYS, pool);
    for (int unsigned step = 0; step < 60; step++) begin
      if (drv_q.size() == 0) begin
        line_addr_t choice;
        choice = pool[$urandom_range(pool.size()-1, 0)];
        if (!line_open.exists(choice)) begin
          void'(issue(choice, agent_id_t'($urandom_range(15, 0)), random_read()));
        end
      end
      tick();
    end
    check(open_count() > 0 || cmpl_q.size() > 0, "traffic in flight at the reset");
    do_reset(1'b0);
    check(!dir_res_valid, "no result after the reset");
    test_random(300, 3);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    rst_n = 1'b0;
    cfg   = '0;
    trk_dir_req_valid = 1'b0;
    trk_dir_req = '0;
    trk_dir_cmpl_valid = 1'b0;
    trk_dir_cmpl_id = '0;

    test_init();
    test_drain_in_d1();
    test_busy_in_flight(0);
    test_busy_in_flight(1);
    test_ce();
    test_ce_on_park();
    test_ue();
    test_inject();
    test_park();
    for (int unsigned offset = 0; offset <= 5; offset++) begin
      test_wake_window(offset);
    end
    test_park_release();
    test_park_error(1'b1);
    test_park_error(1'b0);
    test_park_error(1'b0, RF_ROW_W - RF_CHECK_W - 2, RF_CHECK_W);
    do_reset(1'b1);
    test_random(4000, 6);
    test_random(4000, 2);
    do_reset(1'b0);
    test_random(4000, 10);
    test_rate(3000, 1'b0);
    test_rate(1000, 1'b1);
    test_reset_in_traffic();
    test_evict_basic();
    test_evict_reservation();
    test_evict_compare(0);
    test_evict_compare(1);
    for (int unsigned delay = 0; delay <= 8; delay++) begin
      test_evict_wake_window(delay);
    end
    test_park_starvation();
    test_wake_two_sets();
    test_replay_yield(0);
    test_replay_yield(16);
    test_evict_rate(2000);
    test_random_evict(4000, 3, 20);
    test_random_evict(3000, 8, 14);

    $display("dir_pipe: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "dir_pipe failed");
    end
    $finish;
  end

  initial begin
    #(64'd1000000000);
    $display("dir_pipe: %0d passed, %0d failed (timeout)", passed, failed + 1);
    $fatal(1, "dir_pipe timed out");
  end

endmodule
