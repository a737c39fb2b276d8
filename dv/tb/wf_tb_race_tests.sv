// Top-level tests of Upgrade, Victim, SF evictions and their races
`include "wf_tb_dispatch.svh"

module wf_tb_race_tests
  import wf_pkg::*;
  import wf_tb_pkg::*;
  import wf_tb_ref_model::*;
(
    input logic clk,
    input logic rst_n
);

  localparam int HOME = int'(HOME_ID);

  // Agents of the eviction scenes: 0 owns the busy lines, 3 to 13 keep them busy
  localparam int BUSY_OWNER = 0;
  localparam int BUSY_FIRST = 3;
  localparam int BUSY_WAYS = SF_WAYS - 1;
  localparam int BUSY_HOLD = 300;

  `include "wf_tb_helpers.svh"

  // Helpers of these tests
  function automatic int rows(row_e row);
    return tb_top.u_mon.model.row_hits[row];
  endfunction

  function automatic int evictions();
    return tb_top.u_mon.model.evictions_started;
  endfunction

  // Requests of one agent leave it one per cycle; a hold delays the agent's next REQ
  task automatic hold_req(int agent, int cycles);
    fab_hold_next[agent][CH_REQ] += cycles;
  endtask

  // Full SF set: line tag 1 owned by victim_owner, tags 2 to 12 by BUSY_OWNER
  task automatic fill_set(int set, int victim_owner);
    push_req(victim_owner, REQ_READ_UNIQUE, make_line(set, 1), tb_cycle);
    for (int w = 0; w < BUSY_WAYS; w++)
      push_req(BUSY_OWNER, REQ_READ_UNIQUE, make_line(set, 2 + w), tb_cycle);
    wait_idle();
  endtask

  // Ways 2 to 12 busy: each gets a ReadShared whose CompAck the fabric holds back
  task automatic make_busy(int set, int hold);
    int first;
    int waited;
    bit all_done;
    first = req_log.size();
    for (int w = 0; w < BUSY_WAYS; w++) begin
      fab_hold_next[BUSY_FIRST+w][CH_RSP] += hold;
      push_req(BUSY_FIRST + w, REQ_READ_SHARED, make_line(set, 2 + w), tb_cycle);
    end
    waited = 0;
    all_done = 0;
    while (!all_done && waited < hold / 2) begin
      @(posedge clk);
      waited++;
      all_done = req_log.size() >= first + BUSY_WAYS;
      for (int i = first; i < req_log.size(); i++) if (!req_log[i].done) all_done = 0;
    end
    tb_check(all_done, $sformatf("set %0d: the ways were not all granted within %0d cycles", set,
                                 hold / 2));
  endtask

  // Upgrade wins: it must be acknowledged (CompAck) before a later forward reaches the new owner
  task automatic t_upgrade_ack_before_fwd(output string reason);
    int idx;
    int upg;
    int rd;
    int first;
    line_addr_t l;
    reason = "";
    for (int round = 0; round < 4; round++) begin
      l = make_line(700 + round, 1);
      run_req(1, REQ_READ_SHARED, l, idx);
      run_req(2, REQ_READ_SHARED, l, idx);
      first = req_log.size();
      // hold the UPG_ACK (even rounds) or the sharer's INV_ACK (odd rounds)
      if (round % 2 == 0) fab_hold_to[1][CH_RSP] += 120;
      else fab_hold_next[2][CH_RSP] += 120;
      push_req(1, REQ_UPGRADE, l, tb_cycle);
      wait_cycles(20);
      push_req(3, (round < 2) ? REQ_READ_SHARED : REQ_READ_UNIQUE, l, tb_cycle);
      wait_idle();
      upg = last_rec(1, l, REQ_UPGRADE, first);
      rd  = last_rec(3, l, (round < 2) ? REQ_READ_SHARED : REQ_READ_UNIQUE, first);
      expect_rec(upg, GS_E, HOME, 1, "winning Upgrade");
      if (round < 2) expect_rec(rd, GS_S, 1, 0, "ReadShared after the Upgrade");
      else expect_rec(rd, GS_E, 1, 0, "ReadUnique after the Upgrade");
      if (upg >= 0 && rd >= 0)
        tb_check(req_log[rd].service_cycle > req_log[upg].complete_cycle, $sformatf(
                 "forward for agent 3 at cycle %0d, before the Upgrade's CompAck left at %0d",
                 req_log[rd].service_cycle,
                 req_log[upg].complete_cycle
                 ));
      expect_copy(2, l, GS_I, "sharer after the Upgrade");
    end
  endtask

  // A Victim crossing a forward to the same agent, in both arrival orders and in the same cycle
  task automatic t_victim_fwd(bit for_unique, output string reason);
    int idx;
    int vic;
    int rd;
    int first;
    int owner_rows;
    int sharer_rows;
    int stale_rows;
    bit victim_first;
    req_opcode_e opcode;
    line_addr_t l;
    reason = "";
    opcode = for_unique ? REQ_READ_UNIQUE : REQ_READ_SHARED;
    for (int round = 0; round < 12; round++) begin
      l = make_line(720 + round, 1);
      run_req(1, REQ_READ_UNIQUE, l, idx);
      if (round % 4 != 3) store_now(1, l);
      first = req_log.size();
      owner_rows = rows(ROW_VIC_OWNER);
      sharer_rows = rows(ROW_VIC_SHARER);
      stale_rows = rows(ROW_VIC_STALE);
      case (round % 3)
        0: hold_req(1, 25);
        1: hold_req(2, 25);
        default: ;
      endcase
      push_cmd(1, CMD_EVICT, l, tb_cycle);
      push_req(2, opcode, l, tb_cycle);
      wait_idle();
      vic = last_rec(1, l, (round % 4 != 3) ? REQ_VICTIM_DIRTY : REQ_VICTIM_CLEAN, first);
      rd  = last_rec(2, l, opcode, first);
      tb_check(vic >= 0 && req_log[vic].done, "Victim crossing a forward: Victim not answered");
      victim_first = rows(ROW_VIC_OWNER) != owner_rows;
      if (round % 3 == 0)
        tb_check(!victim_first, "read first: the Victim was served ahead of the read");
      if (round % 3 == 1)
        tb_check(victim_first, "Victim first: the read was served ahead of the Victim");
      if (victim_first) begin
        expect_rec(rd, GS_E, HOME, 0, "read after the Victim");
      end else begin
        expect_rec(rd, for_unique ? ((round % 4 != 3) ? GS_M : GS_E) : GS_S, 1, 0,
                   "read forwarded to the agent with the Victim");
        if (for_unique)
          tb_check(rows(ROW_VIC_STALE) == stale_rows + 1, "Victim after FwdUnique is not stale");
        else
          tb_check(rows(ROW_VIC_SHARER) == sharer_rows + 1,
                   "Victim after FwdShared is not answered as from a sharer");
      end
      expect_copy(1, l, GS_I, "agent with the Victim");
      // the line is where the home thinks it is
      run_req(3, REQ_READ_UNIQUE, l, idx);
      if (!for_unique && !victim_first) expect_rec(idx, GS_E, HOME, 1, "ReadUnique after both");
      else expect_rec(idx, (round % 4 != 3 && !victim_first) ? GS_M : GS_E, 2, 0,
                      "ReadUnique after both");
    end
  endtask

  // An Upgrade losing to another agent's ReadUnique or Upgrade, both orders and the same cycle
  task automatic t_upgrade_loses(output string reason);
    int idx;
    int upg;
    int other;
    int retry;
    int first;
    int acks;
    int fails;
    req_opcode_e other_op;
    line_addr_t l;
    reason = "";
    for (int round = 0; round < 12; round++) begin
      l = make_line(740 + round, 1);
      run_req(1, REQ_READ_SHARED, l, idx);
      run_req(2, REQ_READ_SHARED, l, idx);
      if (round >= 6) run_req(4, REQ_READ_SHARED, l, idx);
      other_op = (round % 2 == 0) ? REQ_READ_UNIQUE : REQ_UPGRADE;
      first = req_log.size();
      acks = rows(ROW_UPG_ACK);
      fails = rows(ROW_UPG_FAIL);
      case ((round / 2) % 3)
        0: hold_req(1, 25);
        1: hold_req(2, 25);
        default: ;
      endcase
      push_req(1, REQ_UPGRADE, l, tb_cycle);
      push_req(2, other_op, l, tb_cycle);
      wait_idle();
      upg = last_rec(1, l, REQ_UPGRADE, first);
      other = last_rec(2, l, other_op, first);
      tb_check(upg >= 0 && other >= 0 && req_log[upg].done && req_log[other].done,
               "Upgrade race: a request was not answered");
      if (upg < 0 || other < 0) continue;
      if (req_log[upg].grant == GS_E) begin
        // agent 1 won; agent 2 lost its copy to the Inv and is then served by a forward
        tb_check((round / 2) % 3 != 0, "Upgrade held back won anyway");
        expect_rec(upg, GS_E, HOME, (round >= 6) ? 2 : 1, "winning Upgrade");
        if (other_op == REQ_READ_UNIQUE) begin
          expect_rec(other, GS_E, 1, 0, "ReadUnique after the winning Upgrade");
        end else begin
          expect_rec(other, GS_I, HOME, 0, "losing Upgrade");
          retry = last_rec(2, l, REQ_READ_UNIQUE, first);
          expect_rec(retry, GS_E, 1, 0, "ReadUnique reissued after UPG_FAIL");
        end
      end else begin
        tb_check((round / 2) % 3 != 1, "Upgrade sent first lost anyway");
        expect_rec(upg, GS_I, HOME, 0, "losing Upgrade");
        expect_rec(other, GS_E, HOME, (round >= 6) ? 2 : 1, "winner over the Upgrade");
        retry = last_rec(1, l, REQ_READ_UNIQUE, first);
        expect_rec(retry, GS_E, 2, 0, "ReadUnique reissued after UPG_FAIL");
      end
      tb_check(rows(ROW_UPG_ACK) - acks == ((other_op == REQ_UPGRADE) ? 1 : int'(
               req_log[upg].grant == GS_E)) && rows(ROW_UPG_FAIL) - fails == ((other_op ==
               REQ_UPGRADE) ? 1 : int'(req_log[upg].grant != GS_E)), $sformatf(
               "Upgrade race: %0d acknowledged and %0d failed",
               rows(
                   ROW_UPG_ACK
               ) - acks,
               rows(
                   ROW_UPG_FAIL
               ) - fails
               ));
    end
  endtask

  // Back-invalidation of V meeting a request or a Victim for V. Negative offsets send the V
  // request first; zero and small positive ones reach the home while the miss that evicts V is
  // allocated or in the pipeline, so V's speculative read is issued before the eviction exists.
  task automatic collide_round(int set, int offset, int kind, bit hold_invwb, bit dirty);
    int idx;
    int vreq;
    int expected;
    int owner_rows;
    int evictions_before;
    int first;
    longint start;
    line_addr_t v;
    line_addr_t b;
    v = make_line(set, 1);
    b = make_line(set, 2 + BUSY_WAYS);
    fill_set(set, 2);
    if (dirty) store_now(2, v);
    make_busy(set, BUSY_HOLD);
    evictions_before = evictions();
    owner_rows = rows(ROW_VIC_OWNER);
    first = req_log.size();
    if (hold_invwb) fab_hold_next[2][CH_SNP] += 40;
    start = tb_cycle + 2;
    push_req(1, REQ_READ_SHARED, b, start + ((offset < 0) ? -offset : 0));
    case (kind)
      0: push_req(14, REQ_READ_SHARED, v, start + ((offset > 0) ? offset : 0));
      1: push_req(14, REQ_READ_UNIQUE, v, start + ((offset > 0) ? offset : 0));
      default: push_cmd(2, CMD_EVICT, v, start + ((offset > 0) ? offset : 0));
    endcase
    wait_idle();
    idx = last_rec(1, b, REQ_READ_SHARED, first);
    expect_rec(idx, GS_E, HOME, 0, $sformatf("miss in full set %0d", set));
    // A Victim served first frees V's way, so nothing is evicted. A request for V served after
    // V's eviction is itself a miss in the full set and evicts another line.
    if (kind == 2) begin
      expected = 1 - int'(rows(ROW_VIC_OWNER) != owner_rows);
    end else begin
      vreq = last_rec(14, v, (kind == 0) ? REQ_READ_SHARED : REQ_READ_UNIQUE, first);
      expected = (vreq >= 0 && req_log[vreq].data_src == HOME) ? 2 : 1;
    end
    tb_check(evictions() - evictions_before == expected, $sformatf(
             "set %0d (offset %0d, kind %0d): %0d evictions, expected %0d",
             set,
             offset,
             kind,
             evictions() - evictions_before,
             expected
             ));
    // the line as last written, whoever holds it now
    run_req(15, REQ_READ_SHARED, v, idx);
    tb_check(req_log[idx].done && req_log[idx].data_src != -2, "read of the evicted line failed");
  endtask

  task automatic t_evict_collide(output string reason);
    int offsets[] = '{-6, -2, -1, 0, 1, 2, 3, 6, 12, 30};
    int set;
    reason = "";
    set = 800;
    for (int kind = 0; kind < 3; kind++) begin
      foreach (offsets[i]) begin
        collide_round(set, offsets[i], kind, i % 2 == 1, (i + kind) % 4 != 3);
        set++;
      end
    end
  endtask

  // A stale Victim for V reaching the home around the miss that evicts V. Agent 14's Victim is
  // held in the fabric while agent 2 takes V from its victim buffer, so the Victim finds E(2)
  // or, after the eviction, I. Neither takes a way, so the miss evicts V and nothing else.
  task automatic t_evict_stale_victim(output string reason);
    int idx;
    int set;
    int evictions_before;
    longint start;
    line_addr_t v;
    line_addr_t b;
    reason = "";
    for (int offset = -6; offset <= 8; offset++) begin
      set = 940 + offset;
      v = make_line(set, 1);
      b = make_line(set, 2 + BUSY_WAYS);
      fill_set(set, 2);
      make_busy(set, BUSY_HOLD);
      run_req(14, REQ_READ_UNIQUE, v, idx);
      evictions_before = evictions();
      hold_req(14, 40);
      push_cmd(14, CMD_EVICT, v, tb_cycle);
      push_req(2, REQ_READ_UNIQUE, v, tb_cycle + 1);
      start = tb_cycle + 42 + offset;
      push_req(1, REQ_READ_SHARED, b, start);
      wait_idle();
      expect_copy(14, v, GS_I, "agent with the stale Victim");
      tb_check(evictions() - evictions_before == 1, $sformatf(
               "offset %0d: %0d evictions for one miss beside a stale Victim",
               offset,
               evictions() - evictions_before
               ));
    end
  endtask

  // A lookup of V one, two or three cycles behind the miss that evicts V, so it is in D2, D1 or
  // D0 when the eviction is in D3
  task automatic t_evict_compare_pipe(output string reason);
    int idx;
    int miss;
    int evictions_before;
    int first;
    longint start;
    line_addr_t v;
    line_addr_t b;
    reason = "";
    for (int round = 0; round < 6; round++) begin
      v = make_line(860 + round, 1);
      b = make_line(860 + round, 2 + BUSY_WAYS);
      fill_set(860 + round, 2);
      if (round < 3) store_now(2, v);
      make_busy(860 + round, BUSY_HOLD);
      evictions_before = evictions();
      first = req_log.size();
      start = tb_cycle + 2;
      push_req(1, REQ_READ_SHARED, b, start);
      push_req(14, (round % 2 == 0) ? REQ_READ_SHARED : REQ_READ_UNIQUE, v,
               start + 1 + round % 3);
      wait_idle();
      expect_rec(last_rec(1, b, REQ_READ_SHARED, first), GS_E, HOME, 0, "miss that evicts");
      idx = last_rec(14, v, (round % 2 == 0) ? REQ_READ_SHARED : REQ_READ_UNIQUE, first);
      expect_rec(idx, GS_E, HOME, 0, "lookup of the line being evicted");
      // the lookup of V replays as a miss in the full set and evicts another line
      tb_check(evictions() - evictions_before == 2, $sformatf(
               "%0d evictions for the miss and the replayed lookup, expected 2",
               evictions() - evictions_before
               ));
      miss = last_rec(1, b, REQ_READ_SHARED, first);
      if (idx >= 0 && miss >= 0 && req_log[idx].send_cycle - req_log[miss].send_cycle != 1 + round % 3)
        tb_error($sformatf(
                 "lookup of the evicted line reached the home %0d cycles after the miss, not %0d",
                 req_log[idx].send_cycle - req_log[miss].send_cycle,
                 1 + round % 3
                 ));
    end
  endtask

  // More evictions than eviction slots while the tracker is full and snoop answers are slow
  localparam int FULL_SETS = EVICT_SLOTS + 4;

  task automatic t_evict_full_tracker(output string reason);
    int first;
    int evictions_before;
    int worst_retries;
    reason = "";
    for (int s = 0; s < FULL_SETS; s++) begin
      for (int w = 0; w < SF_WAYS; w++)
        push_req((s + w) % NUM_CACHE_AGENTS, REQ_READ_UNIQUE, make_line(900 + s, 1 + w),
                 tb_cycle);
    end
    wait_idle();
    for (int s = 0; s < FULL_SETS; s += 2) store_now(s % NUM_CACHE_AGENTS, make_line(900 + s, 1));
    knob_axi_fixed_lat = 400;
    knob_fab_snp_resp_delay = 150;
    first = req_log.size();
    evictions_before = evictions();
    for (int i = 0; i < 112; i++)
      push_req(i % NUM_CACHE_AGENTS, REQ_READ_SHARED, make_line(1200 + i, 1), tb_cycle);
    wait_cycles(40);
    for (int s = 0; s < FULL_SETS; s++)
      push_req((s + 5) % NUM_CACHE_AGENTS, REQ_READ_SHARED, make_line(900 + s, 20), tb_cycle);
    wait_idle();
    worst_retries = 0;
    for (int i = first; i < req_log.size(); i++)
      if (req_log[i].retries > worst_retries) worst_retries = req_log[i].retries;
    $display("evict_full_tracker: %0d evictions, at most %0d in flight, worst %0d retries",
             evictions() - evictions_before, tb_top.u_mon.model.evictions_peak, worst_retries);
    tb_check(evictions() - evictions_before == FULL_SETS, $sformatf(
             "%0d evictions for %0d misses in full sets", evictions() - evictions_before, FULL_SETS));
    tb_check(tb_top.u_mon.model.evictions_peak <= EVICT_SLOTS, $sformatf(
             "%0d evictions in flight, more than the %0d slots",
             tb_top.u_mon.model.evictions_peak,
             EVICT_SLOTS
             ));
    tb_check(tb_top.u_mon.model.evictions_peak > 1, "evictions never overlapped");
    tb_check(worst_retries <= 1, $sformatf("a request was retried %0d times", worst_retries));
    knob_axi_fixed_lat = 0;
    knob_fab_snp_resp_delay = 0;
  endtask

  // Every way of a set busy and released one by one while new misses to the set keep coming.
  // Parked lookups replay oldest first, so the misses commit in the order they arrived. In MD
  // a miss parks only at its second pass, once its metadata is in, so the fabric and memory run
  // at fixed delays there. The misses then reach the home three cycles apart and their reads
  // come back in that order, one at a time.
  localparam int PARK_SF_SET = 880;
  localparam int PARK_MD_SET = 120;

  function automatic line_addr_t park_line(int k);
    return (tb_variant_md != 0) ? make_md_line(PARK_MD_SET, k) : make_line(PARK_SF_SET, k);
  endfunction

  function automatic bit in_park_set(line_addr_t line_addr);
    if (tb_variant_md != 0) return md_set_of_line(line_addr) == PARK_MD_SET;
    return sf_set_of(line_addr) == sf_set_t'(PARK_SF_SET);
  endfunction

  task automatic t_park_no_starve(output string reason);
    int first;
    int misses[$];
    int agent;
    int ways;
    int out_of_order;
    longint last_commit;
    reason = "";
    ways = (tb_variant_md != 0) ? MD_WAYS : SF_WAYS;
    if (tb_variant_md != 0) begin
      knob_axi_fixed_lat = 20;
      knob_fab_delay_min = 1;
      knob_fab_delay_max = 1;
    end
    for (int w = 0; w < ways; w++) push_req(BUSY_OWNER, REQ_READ_UNIQUE, park_line(1 + w), tb_cycle);
    wait_idle();
    // the last way is kept busy by agent 15 with the others
    for (int w = 0; w < ways; w++) begin
      agent = (w < ways - 1) ? BUSY_FIRST + w : 15;
      fab_hold_next[agent][CH_RSP] += 120 + 9 * w;
      push_req(agent, REQ_READ_SHARED, park_line(1 + w), tb_cycle);
    end
    wait_cycles(60);
    first = req_log.size();
    for (int i = 0; i < 60; i++) begin
      agent = (i % 3 == 0) ? 1 : ((i % 3 == 1) ? 2 : 14);
      push_req(agent, REQ_READ_SHARED, park_line(20 + i), tb_cycle + 3 * i);
    end
    wait_idle();
    for (int i = first; i < req_log.size(); i++)
      if (req_log[i].opcode == REQ_READ_SHARED && in_park_set(req_log[i].line_addr))
        misses.push_back(i);
    misses.sort() with (req_log[item].send_cycle);
    out_of_order = 0;
    last_commit = -1;
    foreach (misses[i]) begin
      tb_check(req_log[misses[i]].done && req_log[misses[i]].retries == 0 &&
               req_log[misses[i]].commit_cycle >= 0, $sformatf(
               "miss %0d of the set was not served once", i));
      if (req_log[misses[i]].commit_cycle < last_commit) out_of_order++;
      last_commit = req_log[misses[i]].commit_cycle;
    end
    $display("park_no_starve: %0d misses to one set, %0d committed ahead of an older one",
             misses.size(), out_of_order);
    tb_check(misses.size() == 60, $sformatf("%0d misses found, 60 sent", misses.size()));
    tb_check(out_of_order == 0, $sformatf(
             "%0d misses committed ahead of an older parked miss of their set", out_of_order));
  endtask

  // Streams in which every miss evicts a way of a full set. Each miss brings inbound traffic of
  // its own: a clean holder answers the eviction on RSP beside the grant's COMP_ACK, and a dirty
  // holder sends two DAT beats. The stream therefore runs at about half a request per cycle, and
  // the channel that fills first must stay busy.
  typedef enum int {
    EVICT_CLEAN,
    EVICT_DIRTY,
    EVICT_MIXED
  } evict_flavour_e;

  localparam int RATE_SETS = 120;
  localparam int RATE_SET_BASE = 1000;
  localparam int RATE_MISS_TAG = 20;
  localparam int RATE_HIT_SET_BASE = 1300;
  localparam int RATE_WARM = 24;
  localparam int RATE_WINDOW = 128;
  localparam real RATE_BUSY_MIN = 0.95;

  task automatic t_target_evict_rate(evict_flavour_e flavour, string name, output string reason);
    line_addr_t lines[$];
    bit is_hit[$];
    int owner[$];
    int first;
    int idx;
    int agent;
    int calib;
    int idle_delay;
    int evictions_before;
    int misses;
    int hits;
    logic [31:0] parks;
    logic [31:0] parks_after;
    logic [31:0] passes;
    logic [31:0] passes_after;
    longint t0;
    longint first_commit;
    longint retry_cycle;
    int in_order;
    bit in_order_broken;
    int looked_up;
    longint evict_open_sum;
    int evict_open_peak;
    int evicted;
    int ev_start;
    int rsp_busy;
    int dat_busy;
    int busy;
    int hits_on_time;
    int hits_judged;
    string late_hits;
    int hits_not_served;
    int worst_delay;
    int delay;
    real lookup_rate;
    real evict_rate;
    real busy_rate;
    real rsp_rate;
    real dat_rate;
    string channel;
    reason = "";
    channel = (flavour == EVICT_DIRTY) ? "DAT" : "RSP";

    // The stream: misses only, or a miss and a hit in turn. A hit asks for a line that another
    // agent owns in a set of its own, so it takes no way and is forwarded.
    misses = (flavour == EVICT_MIXED) ? RATE_SETS / 2 : RATE_SETS;
    for (int i = 0; i < RATE_SETS; i++) begin
      if (flavour == EVICT_MIXED && i % 2 == 1) begin
        lines.push_back(make_line(RATE_HIT_SET_BASE + i / 2, 1));
        is_hit.push_back(1);
        owner.push_back((i + 5) % NUM_CACHE_AGENTS);
      end else begin
        lines.push_back(make_line(RATE_SET_BASE + i, RATE_MISS_TAG));
        is_hit.push_back(0);
        owner.push_back(-1);
      end
    end
    hits = RATE_SETS - misses;

    // Full sets, every way owned clean or dirty
    for (int s = 0; s < RATE_SETS; s++) begin
      if (is_hit[s]) continue;
      for (int w = 0; w < SF_WAYS; w++) begin
        agent = (s * SF_WAYS + w) % NUM_CACHE_AGENTS;
        push_req(agent, REQ_READ_UNIQUE, make_line(RATE_SET_BASE + s, 1 + w), tb_cycle);
        if (flavour == EVICT_DIRTY)
          push_cmd(agent, CMD_STORE, make_line(RATE_SET_BASE + s, 1 + w), tb_cycle);
      end
    end
    foreach (lines[i]) if (is_hit[i]) push_req(owner[i], REQ_READ_UNIQUE, lines[i], tb_cycle);
    wait_idle();
    tb_top.wait_axi_quiet();
    if (flavour == EVICT_DIRTY)
      for (int s = 0; s < RATE_SETS; s += 37)
        expect_state((s * SF_WAYS) % NUM_CACHE_AGENTS, make_line(RATE_SET_BASE + s, 1), GS_M,
                     $sformatf("%s: full set", name));

    // Lookup delay of a lone forwarded hit on the idle slice
    idle_delay = -1;
    if (flavour == EVICT_MIXED) begin
      do_req(3, REQ_READ_UNIQUE, make_line(RATE_HIT_SET_BASE + hits, 1), idx);
      first = req_log.size();
      do_req(4, REQ_READ_SHARED, make_line(RATE_HIT_SET_BASE + hits, 1), idx);
      calib = last_rec(4, make_line(RATE_HIT_SET_BASE + hits, 1), REQ_READ_SHARED, first);
      if (calib < 0 || req_log[calib].commit_cycle < 0) begin
        reason = "no lookup seen for the hit on the idle slice";
        tb_error($sformatf("%s: %s", name, reason));
        return;
      end
      idle_delay = int'(req_log[calib].commit_cycle - req_log[calib].send_cycle);
      wait_idle();
      tb_top.wait_axi_quiet();
    end

    // One request per cycle, each from the next agent
    first = req_log.size();
    evictions_before = evictions();
    read_event_count(PERF_DIR_PARK, parks);
    read_event_count(PERF_DIR_PASS, passes);
    t0 = tb_cycle + 2;
    foreach (lines[i]) push_req(i % NUM_CACHE_AGENTS, REQ_READ_SHARED, lines[i], t0 + i);

    // the window opens a few lookups into the stream
    first_commit = -1;
    retry_cycle = -1;
    while (first_commit < 0) begin
      @(posedge clk);
      if (tb_top.u_dut.dir_res_valid) first_commit = tb_cycle;
    end
    repeat (RATE_WARM) begin
      @(posedge clk);
      if (tb_top.home_fab_retry_valid && tb_top.home_fab_retry.opcode == RTY_RETRY_ACK &&
          retry_cycle < 0)
        retry_cycle = tb_cycle;
    end
    looked_up = 0;
    rsp_busy = 0;
    dat_busy = 0;
    evict_open_sum = 0;
    evict_open_peak = 0;
    ev_start = evictions();
    for (int c = 0; c < RATE_WINDOW; c++) begin
      @(posedge clk);
      if (tb_top.u_bw_counters.first_result()) looked_up++;
      if (tb_top.fab_home_rsp_valid) rsp_busy++;
      if (tb_top.fab_home_dat_valid) dat_busy++;
      evict_open_sum += tb_top.u_mon.model.evictions_open;
      if (tb_top.u_mon.model.evictions_open > evict_open_peak)
        evict_open_peak = tb_top.u_mon.model.evictions_open;
      if (tb_top.home_fab_retry_valid && tb_top.home_fab_retry.opcode == RTY_RETRY_ACK &&
          retry_cycle < 0)
        retry_cycle = tb_cycle;
    end
    evicted = evictions() - ev_start;
    while (!tb_idle()) begin
      @(posedge clk);
      if (tb_top.home_fab_retry_valid && tb_top.home_fab_retry.opcode == RTY_RETRY_ACK &&
          retry_cycle < 0)
        retry_cycle = tb_cycle;
    end
    read_event_count(PERF_DIR_PARK, parks_after);
    read_event_count(PERF_DIR_PASS, passes_after);
    lookup_rate = real'(looked_up) / real'(RATE_WINDOW);
    evict_rate = real'(evicted) / real'(RATE_WINDOW);
    rsp_rate = real'(rsp_busy) / real'(RATE_WINDOW);
    dat_rate = real'(dat_busy) / real'(RATE_WINDOW);
    busy = (flavour == EVICT_DIRTY) ? dat_busy : rsp_busy;
    busy_rate = real'(busy) / real'(RATE_WINDOW);

    // Accepted one per cycle while the tracker had room: every request up to the first one
    // retried reached the port in the cycle after the one before it
    in_order = 0;
    in_order_broken = 0;
    for (int i = 0; i < lines.size(); i++) begin
      idx = last_rec(i % NUM_CACHE_AGENTS, lines[i], REQ_READ_SHARED, first);
      if (idx < 0) begin
        in_order_broken = 1;
        break;
      end
      if (i == 0) t0 = req_log[idx].first_send_cycle;
      if (req_log[idx].first_send_cycle != t0 + i) begin
        in_order_broken = 1;
        break;
      end
      if (req_log[idx].sends != 1) break;
      in_order++;
    end

    // Hits accepted while the tracker had room, each looked up as soon as a lone hit on the
    // idle slice
    hits_on_time = 0;
    hits_judged = 0;
    hits_not_served = 0;
    worst_delay = idle_delay;
    foreach (lines[i]) begin
      if (!is_hit[i]) continue;
      idx = last_rec(i % NUM_CACHE_AGENTS, lines[i], REQ_READ_SHARED, first);
      if (idx < 0 || !req_log[idx].done || req_log[idx].grant != GS_S ||
          req_log[idx].data_src != owner[i]) begin
        hits_not_served++;
        continue;
      end
      if (retry_cycle >= 0 && req_log[idx].first_send_cycle >= retry_cycle) continue;
      hits_judged++;
      delay = (req_log[idx].commit_cycle < 0) ? 1 << 20 :
          int'(req_log[idx].commit_cycle - req_log[idx].send_cycle);
      if (delay == idle_delay) hits_on_time++;
      else late_hits = {late_hits, $sformatf(" %0d:%0d", i, delay)};
      if (delay > worst_delay) worst_delay = delay;
    end

    $display(
        "MEASURE %s %0.2f lookups and %0.2f evictions per cycle over %0d cycles, %s busy %0.1f%% (target %0.0f%%), RSP %0.1f%% and DAT %0.1f%%, %0.1f evictions in flight on average (peak %0d)",
        name, lookup_rate, evict_rate, RATE_WINDOW, channel, 100.0 * busy_rate,
        100.0 * RATE_BUSY_MIN, 100.0 * rsp_rate, 100.0 * dat_rate,
        real'(evict_open_sum) / real'(RATE_WINDOW), evict_open_peak);
    $display(
        "MEASURE %s %0d of %0d requests accepted one per cycle%s, %0d misses, %0d parks, %0d pipeline passes",
        name, in_order, lines.size(),
        (retry_cycle < 0) ? " with no retry" : $sformatf(" before the first retry in cycle %0d",
                                                         retry_cycle - t0),
        misses, parks_after - parks, passes_after - passes);
    if (flavour == EVICT_MIXED)
      $display(
          "MEASURE %s %0d of %0d hits accepted before any retry looked up %0d cycles after REQ as on an idle slice (target all, worst %0d cycles)",
          name, hits_on_time, hits_judged, idle_delay, worst_delay);
    if (late_hits != "")
      $display("%s: late hits as position in the stream and cycles from REQ to lookup:%s", name,
               late_hits);

    // The scene must be what it claims
    tb_check(evictions() - evictions_before == misses, $sformatf(
             "%s: %0d evictions for %0d misses in full sets", name,
             evictions() - evictions_before, misses));
    tb_check(!in_order_broken, $sformatf(
             "%s: only %0d requests accepted one per cycle while the tracker had room", name,
             in_order));
    tb_check(hits_judged * 4 >= hits * 3, $sformatf(
             "%s: only %0d of %0d hits reached the port before the first retry", name,
             hits_judged, hits));
    tb_check(hits_not_served == 0, $sformatf(
             "%s: %0d requests chosen as hits were not forwarded by their owner", name,
             hits_not_served));

    // The target
    tb_check(busy_rate >= RATE_BUSY_MIN, $sformatf(
             "%s missed: %s busy %0.1f%% of %0d cycles", name, channel, 100.0 * busy_rate,
             RATE_WINDOW));
    tb_check(hits_on_time == hits_judged, $sformatf(
             "%s missed: %0d of %0d hits looked up without delay", name, hits_on_time,
             hits_judged));
    if (busy_rate < RATE_BUSY_MIN)
      reason = $sformatf("target missed: %s busy %0.1f%%, target %0.0f%%", channel,
                         100.0 * busy_rate, 100.0 * RATE_BUSY_MIN);
    else if (hits_on_time != hits_judged)
      reason = $sformatf("target missed: %0d of %0d hits looked up without delay", hits_on_time,
                         hits_judged);
  endtask

  // A read of an uncached line issues its AXI read within 3 cycles even when it is captured
  // while an eviction is being created, whose line search has its own tracker port
  task automatic t_target_ar_latency_evict(output string reason);
    int first;
    int evictions_before;
    int idx;
    longint start;
    longint lat;
    longint worst;
    line_addr_t probe;
    reason = "";
    for (int s = 0; s < 32; s++)
      for (int w = 0; w < SF_WAYS; w++)
        push_req((s + w) % 14, REQ_READ_UNIQUE, make_line(1000 + s, 1 + w), tb_cycle);
    wait_idle();
    tb_top.wait_axi_quiet();
    first = req_log.size();
    evictions_before = evictions();
    start = tb_cycle + 4;
    for (int s = 0; s < 32; s++) begin
      push_req(s % 14, REQ_READ_SHARED, make_line(1000 + s, 20), start + 12 * s);
      push_req(15, REQ_READ_SHARED, make_line(1400 + s, 1), start + 12 * s + 2 + s % 6);
    end
    wait_idle();
    worst = 0;
    for (int s = 0; s < 32; s++) begin
      probe = make_line(1400 + s, 1);
      idx = last_rec(15, probe, REQ_READ_SHARED, first);
      if (idx < 0 || !tb_top.u_mem.first_ar_cycle.exists(probe)) begin
        tb_error($sformatf("target_ar_latency_evict: no AXI read for line %h", probe));
        continue;
      end
      lat = tb_top.u_mem.first_ar_cycle[probe] - req_log[idx].first_send_cycle;
      if (lat > worst) worst = lat;
    end
    tb_check(evictions() - evictions_before == 32, $sformatf(
             "target_ar_latency_evict: %0d evictions for 32 misses in full sets",
             evictions() - evictions_before
             ));
    judge_latency("target_ar_latency_evict", "REQ to ARVALID while evictions are created", "AR",
                  worst, 3, reason);
  endtask

  // The random tests of these features must have exercised them
  function automatic void random_summary(string name);
    int won;
    int lost;
    int victims;
    won = 0;
    lost = 0;
    victims = 0;
    foreach (req_log[i]) begin
      if (!req_log[i].done) continue;
      if (req_log[i].opcode == REQ_UPGRADE && req_log[i].grant == GS_E) won++;
      if (req_log[i].opcode == REQ_UPGRADE && req_log[i].grant == GS_I) lost++;
      if (req_log[i].opcode inside {REQ_VICTIM_CLEAN, REQ_VICTIM_DIRTY}) victims++;
    end
    $display("%s: %0d Upgrades won, %0d lost, %0d Victims, %0d evictions (%0d stale Victims)",
             name, won, lost, victims, evictions(), rows(ROW_VIC_STALE));
    if (knob_en_upgrade != 0)
      tb_check(won > 0 && lost > 0, $sformatf("%s: %0d Upgrades won and %0d lost", name, won, lost
               ));
    if (knob_en_victim != 0) begin
      tb_check(victims > 0, $sformatf("%s: no Victim was sent", name));
      // MD has no evictions; its directory-cache writebacks are counted by the MD tests
      if (knob_rnd_sets != 0 && tb_variant_md == 0)
        tb_check(evictions() > 0, $sformatf("%s: no eviction", name));
    end
  endfunction

  // Settings
  function automatic void tune_random(string name);
    case (name)
      "random_upgrade": begin
        knob_rnd_reqs = 150;
        knob_rnd_lines = 16;
        knob_rnd_ru_pct = 60;
        knob_rnd_upgrade_pct = 70;
        knob_rnd_store_pct = 20;
      end
      "random_victim": begin
        knob_rnd_reqs = 150;
        knob_rnd_sets = 4;
        knob_rnd_lines = 4 * 40;
        knob_rnd_capacity = 24;
        knob_rnd_reuse_pct = 30;
        knob_rnd_evict_pct = 25;
        knob_rnd_store_pct = 20;
      end
      "random_caching": begin
        knob_en_upgrade = 1;
        knob_en_victim = 1;
        knob_rnd_reqs = 200;
        knob_rnd_sets = 3;
        knob_rnd_lines = 3 * 48;
        knob_rnd_capacity = 20;
        knob_rnd_reuse_pct = 50;
        knob_rnd_evict_pct = 15;
        knob_rnd_ru_pct = 50;
        knob_rnd_upgrade_pct = 60;
        knob_rnd_store_pct = 20;
        knobs_backpressure();
      end
      default: ;
    endcase
  endfunction

  function automatic bit owns(string name);
    return name inside {"upgrade_ack_before_fwd", "victim_fwd_shared", "victim_fwd_unique",
                        "upgrade_loses", "evict_collide", "evict_compare_pipe",
                        "evict_full_tracker", "park_no_starve", "target_evict_rate",
                        "target_evict_rate_dirty", "target_evict_rate_mixed",
                        "target_ar_latency_evict", "evict_stale_victim"};
  endfunction

  function automatic bit configure(string name);
    if (!owns(name)) return 0;
    case (name)
      "evict_compare_pipe": begin
        knob_fab_delay_min = 1;
        knob_fab_delay_max = 1;
        knob_fab_reorder   = 0;
      end
      "target_ar_latency_evict": knobs_fixed_latency(10);
      "target_evict_rate", "target_evict_rate_dirty", "target_evict_rate_mixed": begin
        knobs_fixed_latency(10);
        knob_fab_snp_depth = 32;
        knob_fab_rsp_depth = 32;
        knob_fab_dat_depth = 63;
      end
      default: ;
    endcase
    knob_en_upgrade = 1;
    knob_en_victim  = 1;
    return 1;
  endfunction

  task automatic run(string name, output string reason);
    reason = "";
    case (name)
      "upgrade_ack_before_fwd": t_upgrade_ack_before_fwd(reason);
      "victim_fwd_shared": t_victim_fwd(0, reason);
      "victim_fwd_unique": t_victim_fwd(1, reason);
      "upgrade_loses": t_upgrade_loses(reason);
      "evict_collide": t_evict_collide(reason);
      "evict_compare_pipe": t_evict_compare_pipe(reason);
      "evict_stale_victim": t_evict_stale_victim(reason);
      "evict_full_tracker": t_evict_full_tracker(reason);
      "park_no_starve": t_park_no_starve(reason);
      "target_evict_rate": t_target_evict_rate(EVICT_CLEAN, name, reason);
      "target_evict_rate_dirty": t_target_evict_rate(EVICT_DIRTY, name, reason);
      "target_evict_rate_mixed": t_target_evict_rate(EVICT_MIXED, name, reason);
      "target_ar_latency_evict": t_target_ar_latency_evict(reason);
      default: reason = $sformatf("unknown test %s", name);
    endcase
  endtask

  // Dispatch
  `WF_TB_DISPATCH(owns(tb_test_name))

endmodule
