// Behavioral private cache of one caching agent
//
// The cache is a class rather than the body of wf_tb_cache_agent, because Verilator writes out a
// module's code once per instance and a class's once, and the sixteen copies took more compile
// time than the rest of the testbench.
import wf_pkg::*;
import wf_tb_pkg::*;

class wf_tb_cache_model;

  int agent_id;

  typedef struct {
    bit           valid;
    req_opcode_e  opcode;
    line_addr_t   line_addr;
    int           word;
    atomic_op_e   atomic_op;
    logic [63:0]  operand;
    logic [63:0]  compare;
    int           rec;
    bit           sent_granted;
    bit           waiting_grant;
    longint       retry_cycle;
    bit [1:0]     beats;
    line_data_t   data;
    bit           have_hdr;
    bit           upg_ack;
    grant_state_e grant;
    int           ack_cnt;
    agent_vec_t   ack_from;
    int           data_src;
    trk_id_t      home_txn;
    bit           poison;
    bit           pulled;
    logic [2:0]   low_bits;
  } pending_t;

  pending_t pend[256];
  // CREDIT_GRANTs that overtook their RETRY_ACK in the fabric, per class
  int early_grants[NUM_CLS];
  int line_txn[line_addr_t];
  int free_txn[$];
  int issued_random;
  longint next_random;
  longint stores;
  int bad_issued;

  function automatic void clear_model();
    for (int t = 0; t < 256; t++) pend[t].valid = 0;
    line_txn.delete();
    free_txn.delete();
    for (int t = 0; t < 256; t++) free_txn.push_back(t);
    issued_random = 0;
    next_random   = 0;
    foreach (early_grants[c]) early_grants[c] = 0;
  endfunction

  function new();
    clear_model();
    stores = 0;
    bad_issued = 0;
  endfunction

  function automatic bit is_victim(req_opcode_e opcode);
    return opcode inside {REQ_VICTIM_CLEAN, REQ_VICTIM_DIRTY};
  endfunction

  function automatic bit malformed(int t);
    return pend[t].opcode == REQ_ATOMIC && (pend[t].atomic_op == 3'd7 || pend[t].low_bits != '0);
  endfunction

  // Messages
  function automatic void send_rsp(agent_id_t tgt, rsp_opcode_e opcode, agent_txn_t txn,
                                   trk_id_t home_txn, grant_state_e state);
    rsp_msg_t r;
    r = '0;
    r.src = agent_id_t'(agent_id);
    r.tgt = tgt;
    r.opcode = opcode;
    r.txn = txn;
    r.state = state;
    r.ack_cnt = '0;
    agent_send(agent_id, msg_rsp(rsp_with_home_txn(r, home_txn)));
  endfunction

  function automatic void send_line(agent_id_t tgt, dat_opcode_e opcode, agent_txn_t txn,
                                    trk_id_t home_txn, grant_state_e state, ack_cnt_t ack_cnt,
                                    line_data_t data, logic [1:0] poison = '0);
    dat_msg_t d;
    for (int b = 0; b < BEATS; b++) begin
      d = '0;
      d.src = agent_id_t'(agent_id);
      d.tgt = tgt;
      d.opcode = opcode;
      d.txn = txn;
      d.beat = b[0];
      d.state = state;
      d.ack_cnt = ack_cnt;
      d.poison = poison[b];
      d.be = '1;
      d.data = data[b*DATA_W+:DATA_W];
      agent_send(agent_id, msg_dat(dat_with_home_txn(d, home_txn)));
    end
  endfunction

  function automatic void send_req(int t, bit granted);
    req_msg_t r;
    r = '0;
    r.opcode = pend[t].opcode;
    r.src = agent_id_t'(agent_id);
    r.txn = agent_txn_t'(t);
    r.addr = {pend[t].line_addr, {LINE_OFS_W{1'b0}}};
    if (pend[t].opcode == REQ_ATOMIC) begin
      r.addr[5:3] = 3'(pend[t].word);
      r.addr[2:0] = pend[t].low_bits;
      r.atomic_op = pend[t].atomic_op;
    end
    r.granted = granted;
    pend[t].sent_granted = granted;
    agent_send(agent_id, msg_req(r));
  endfunction

  // Issue
  function automatic bit issue(req_opcode_e opcode, line_addr_t line_addr,
                               atomic_op_e atomic_op = ATM_ADD, bit fixed = 0, int word = 0,
                               logic [63:0] operand = '0, logic [63:0] compare = '0,
                               bit granted = 0, logic [2:0] low_bits = '0);
    int t;
    tb_rec_t rec;
    pending_t blank;
    if (line_txn.exists(line_addr) || free_txn.size() == 0) return 0;
    t = free_txn.pop_front();
    pend[t] = blank;
    pend[t].valid = 1;
    pend[t].opcode = opcode;
    pend[t].line_addr = line_addr;
    pend[t].data_src = -1;
    if (opcode == REQ_ATOMIC) begin
      pend[t].word = $urandom_range(7);
      pend[t].low_bits = low_bits;
      pend[t].atomic_op = atomic_op;
      pend[t].operand = {$urandom, $urandom};
      pend[t].compare = ($urandom_range(1) == 0) ?
          golden_read(line_addr) [pend[t].word*64+:64] : {$urandom, $urandom};
      if (fixed) begin
        pend[t].word = word;
        pend[t].operand = operand;
        pend[t].compare = compare;
      end
    end
    rec.agent = agent_id;
    rec.txn = agent_txn_t'(t);
    rec.opcode = opcode;
    rec.line_addr = line_addr;
    rec.issue_cycle = tb_cycle;
    rec.first_send_cycle = -1;
    rec.send_cycle = -1;
    rec.complete_cycle = -1;
    rec.data_src = -1;
    rec.service_index = -1;
    rec.service_cycle = -1;
    rec.commit_cycle = -1;
    req_log.push_back(rec);
    pend[t].rec = req_log.size() - 1;
    req_open[rec_key(agent_id, agent_txn_t'(t))] = pend[t].rec;
    line_txn[line_addr] = t;
    agent_outstanding[agent_id]++;
    if (is_victim(opcode)) agent_victims_open[agent_id]++;
    send_req(t, granted);
    if (knob_verbose > 1)
      $display(
          "[%0t] agent %0d issues %s line %h txn %0d", $time, agent_id, opcode.name(), line_addr, t
      );
    return 1;
  endfunction

  function automatic void finish(int t, grant_state_e grant);
    int r;
    r = pend[t].rec;
    req_log[r].done = 1;
    req_log[r].complete_cycle = tb_cycle;
    req_log[r].grant = grant;
    req_log[r].ack_cnt = pend[t].ack_cnt;
    req_log[r].data_src = pend[t].data_src;
    req_log[r].poison = pend[t].poison;
    req_open.delete(rec_key(agent_id, agent_txn_t'(t)));
    line_txn.delete(pend[t].line_addr);
    pend[t].valid = 0;
    free_txn.push_back(t);
    agent_outstanding[agent_id]--;
    if (is_victim(pend[t].opcode)) agent_victims_open[agent_id]--;
    tb_last_progress = tb_cycle;
    tb_completions++;
    if (knob_verbose > 1)
      $display(
          "[%0t] agent %0d done %s line %h txn %0d grant %s acks %0d",
          $time,
          agent_id,
          pend[t].opcode.name(),
          pend[t].line_addr,
          t,
          grant.name(),
          pend[t].ack_cnt
      );
  endfunction

  function automatic agent_txn_t compack_txn(int t);
    return (knob_compack_home_txn != 0) ? agent_txn_t'(pend[t].home_txn) : agent_txn_t'(t);
  endfunction

  // Expected line: what the home held when it sent the data, or what the owner forwarded
  function automatic line_data_t expected_line(int t);
    if (req_log[pend[t].rec].have_snapshot) return req_log[pend[t].rec].snapshot;
    return golden_read(pend[t].line_addr);
  endfunction

  // Grant: data (or UpgAck) plus every InvAck
  function automatic void try_complete(int t);
    line_data_t golden;
    agent_txn_t ack_txn;
    if (!pend[t].valid || is_victim(pend[t].opcode)) return;
    if (pend[t].opcode == REQ_UPGRADE) begin
      if (!pend[t].upg_ack) return;
    end else if (pend[t].beats != 2'b11) begin
      return;
    end
    if ($countones(pend[t].ack_from) < pend[t].ack_cnt) return;
    tb_check($countones(pend[t].ack_from) == pend[t].ack_cnt, $sformatf(
             "agent %0d txn %0d: %0d InvAcks for an ack count of %0d",
             agent_id,
             t,
             $countones(
                 pend[t].ack_from
             ),
             pend[t].ack_cnt
             ));

    // Atomic: state I and the old word at its place
    if (pend[t].opcode == REQ_ATOMIC) begin
      tb_check(pend[t].grant == GS_I && pend[t].ack_cnt == 0, $sformatf(
               "agent %0d: atomic line %h granted %s with %0d acks",
               agent_id,
               pend[t].line_addr,
               pend[t].grant.name(),
               pend[t].ack_cnt
               ));
      tb_check(
          req_log[pend[t].rec].have_old &&
               pend[t].data[pend[t].word*64+:64] == req_log[pend[t].rec].expected_old,
          $sformatf(
          "agent %0d: atomic %s line %h word %0d returned %h, old word %h",
          agent_id,
          pend[t].atomic_op.name(),
          pend[t].line_addr,
          pend[t].word,
          pend[t].data[pend[t].word*64+:64],
          req_log[pend[t].rec].expected_old
          ));
      // data in state I grants no copy and is not acknowledged
      finish(t, GS_I);
      return;
    end

    if (pend[t].opcode == REQ_UPGRADE) begin
      tb_check(state_of(agent_id, pend[t].line_addr) == GS_S, $sformatf(
               "agent %0d: UpgAck for line %h held %s",
               agent_id,
               pend[t].line_addr,
               state_of(
                   agent_id, pend[t].line_addr
               ).name()
               ));
      pend[t].data = agent_data[agent_id].exists(pend[t].line_addr) ?
          agent_data[agent_id][pend[t].line_addr] : '0;
      tb_check(pend[t].data == golden_read(pend[t].line_addr), $sformatf(
               "agent %0d: shared copy of line %h differs from the last write at Upgrade",
               agent_id,
               pend[t].line_addr
               ));
      pend[t].grant = GS_E;
    end else if (pend[t].opcode == REQ_READ_UNIQUE) begin
      tb_check(
          pend[t].grant inside {GS_E, GS_M}, $sformatf(
          "agent %0d: ReadUnique line %h granted %s", agent_id, pend[t].line_addr, pend[t].grant.name()
          ));
    end else begin
      tb_check(
          pend[t].grant inside {GS_S, GS_E}, $sformatf(
          "agent %0d: ReadShared line %h granted %s", agent_id, pend[t].line_addr, pend[t].grant.name()
          ));
    end

    if (pend[t].opcode != REQ_UPGRADE) begin
      golden = expected_line(t);
      if (expect_poison.exists(pend[t].line_addr)) begin
        tb_check(pend[t].poison, $sformatf(
                 "agent %0d: line %h read without the expected poison", agent_id, pend[t].line_addr));
        expect_poison.delete(pend[t].line_addr);
      end else if (!pend[t].poison || knob_axi_rerr_pct == 0) begin
        tb_check(!pend[t].poison && pend[t].data == golden, $sformatf(
                 "agent %0d: line %h read %h%s, last written %h",
                 agent_id,
                 pend[t].line_addr,
                 pend[t].data,
                 pend[t].poison ? " poisoned" : "",
                 golden
                 ));
      end
    end
    set_agent_state(agent_id, pend[t].line_addr, pend[t].grant, pend[t].data);
    ack_txn = compack_txn(t);
    send_rsp(HOME_ID, RSP_COMP_ACK, ack_txn, pend[t].home_txn, GS_I);
    finish(t, pend[t].grant);
  endfunction

  // Inbound data beat
  function automatic void take_dat(dat_msg_t d);
    int t;
    t = int'(d.txn);
    if (!pend[t].valid || is_victim(pend[t].opcode) || pend[t].opcode == REQ_UPGRADE) begin
      tb_error($sformatf(
               "agent %0d: %s for txn %0d with no read outstanding", agent_id, d.opcode.name(), t));
      return;
    end
    if (!(d.opcode inside {DAT_COMP_DATA, DAT_FWD_DATA})) begin
      tb_error($sformatf("agent %0d: unexpected %s", agent_id, d.opcode.name()));
      return;
    end
    if (pend[t].beats[d.beat])
      tb_error($sformatf("agent %0d txn %0d: beat %0d twice", agent_id, t, d.beat));
    if (pend[t].have_hdr) begin
      tb_check(
          pend[t].grant == d.state && pend[t].ack_cnt == int'(d.ack_cnt) &&
               pend[t].data_src == int'(d.src) && pend[t].home_txn == dat_home_txn(
          d), $sformatf(
          "agent %0d txn %0d: beats disagree on state, ack count, source or home txn", agent_id, t));
    end
    pend[t].have_hdr = 1;
    pend[t].grant = d.state;
    pend[t].ack_cnt = int'(d.ack_cnt);
    pend[t].data_src = int'(d.src);
    pend[t].home_txn = dat_home_txn(d);
    pend[t].beats[d.beat] = 1'b1;
    pend[t].data[d.beat*DATA_W+:DATA_W] = d.data;
    pend[t].poison |= d.poison;
    if (d.opcode == DAT_COMP_DATA)
      tb_check(d.src == HOME_ID, $sformatf("agent %0d: COMP_DATA from agent %0d", agent_id, d.src));
    else
      tb_check(
          int'(d.src) < NUM_CACHE_AGENTS && int'(d.src) != agent_id && pend[t].opcode != REQ_ATOMIC,
          $sformatf("agent %0d: FWD_DATA from %0d for %s", agent_id, d.src, pend[t].opcode.name()));
  endfunction

  // Inbound response
  function automatic void take_rsp(rsp_msg_t r);
    int t;
    t = int'(r.txn);
    case (r.opcode)
      RSP_INV_ACK: begin
        if (!pend[t].valid || !(pend[t].opcode inside {REQ_READ_UNIQUE, REQ_UPGRADE})) begin
          tb_error($sformatf("agent %0d: InvAck from %0d for txn %0d not waiting", agent_id, r.src, t
                   ));
          return;
        end
        if (int'(r.src) >= NUM_CACHE_AGENTS || pend[t].ack_from[r.src[3:0]]) begin
          tb_error($sformatf("agent %0d: duplicate or bad InvAck from %0d", agent_id, r.src));
          return;
        end
        pend[t].ack_from[r.src[3:0]] = 1'b1;
      end
      RSP_UPG_ACK: begin
        if (!pend[t].valid || pend[t].opcode != REQ_UPGRADE || pend[t].upg_ack) begin
          tb_error($sformatf("agent %0d: UpgAck for txn %0d not upgrading", agent_id, t));
          return;
        end
        tb_check(r.state == GS_E, $sformatf("agent %0d: UpgAck with state %s", agent_id, r.state.name()
                 ));
        pend[t].upg_ack  = 1;
        pend[t].ack_cnt  = int'(r.ack_cnt);
        pend[t].home_txn = rsp_home_txn(r);
        pend[t].data_src = int'(HOME_ID);
      end
      RSP_UPG_FAIL: begin
        line_addr_t line_addr;
        if (!pend[t].valid || pend[t].opcode != REQ_UPGRADE) begin
          tb_error($sformatf("agent %0d: UpgFail for txn %0d not upgrading", agent_id, t));
          return;
        end
        tb_check(state_of(agent_id, pend[t].line_addr) == GS_I, $sformatf(
                 "agent %0d: UpgFail for line %h still held %s",
                 agent_id,
                 pend[t].line_addr,
                 state_of(
                     agent_id, pend[t].line_addr
                 ).name()
                 ));
        line_addr = pend[t].line_addr;
        pend[t].data_src = int'(HOME_ID);
        finish(t, GS_I);
        void'(issue(REQ_READ_UNIQUE, line_addr));
      end
      RSP_DATA_PULL: begin
        if (!pend[t].valid || pend[t].pulled ||
            !(pend[t].opcode inside {REQ_VICTIM_DIRTY, REQ_VICTIM_CLEAN, REQ_ATOMIC})) begin
          tb_error($sformatf("agent %0d: DataPull for txn %0d with nothing to pull", agent_id, t));
          return;
        end
        pend[t].pulled   = 1;
        pend[t].home_txn = rsp_home_txn(r);
        if (pend[t].opcode == REQ_ATOMIC) begin
          line_data_t operand;
          tb_merge_t  m;
          operand = '0;
          operand[63:0] = pend[t].operand;
          operand[127:64] = pend[t].compare;
          m.rec = pend[t].rec;
          m.agent = agent_id;
          m.home_txn = pend[t].home_txn;
          m.line_addr = pend[t].line_addr;
          m.atomic = 1;
          m.atomic_op = pend[t].atomic_op;
          m.word = pend[t].word;
          m.operand = pend[t].operand;
          m.compare = pend[t].compare;
          m.beats = '0;
          // a malformed atomic leaves the word as it was
          if (!malformed(t)) pending_merge.push_back(m);
          send_line(HOME_ID, DAT_WR_DATA, agent_txn_t'(pend[t].home_txn), pend[t].home_txn, GS_I,
                    '0, operand);
        end else begin
          tb_check(pend[t].opcode == REQ_VICTIM_DIRTY && victim_state[agent_id].exists(
                   pend[t].line_addr) && victim_state[agent_id][pend[t].line_addr] == GS_M,
                   $sformatf(
                   "agent %0d: DataPull for %s of line %h, victim buffer holds %s",
                   agent_id,
                   pend[t].opcode.name(),
                   pend[t].line_addr,
                   copy_of(
                       agent_id, pend[t].line_addr
                   ).name()
                   ));
          send_line(HOME_ID, DAT_WR_DATA, agent_txn_t'(pend[t].home_txn), pend[t].home_txn, GS_I,
                    '0, victim_data[agent_id].exists(pend[t].line_addr
                    ) ? victim_data[agent_id][pend[t].line_addr] : '0);
          // the home has the data now and may grant the line elsewhere, so the copy is clean
          if (victim_state[agent_id].exists(pend[t].line_addr))
            victim_state[agent_id][pend[t].line_addr] = GS_E;
        end
      end
      RSP_VIC_ACK: begin
        if (!pend[t].valid || !is_victim(pend[t].opcode)) begin
          tb_error($sformatf("agent %0d: VicAck for txn %0d without a Victim", agent_id, t));
          return;
        end
        tb_check(!agent_state[agent_id].exists(pend[t].line_addr), $sformatf(
                 "agent %0d: line %h is cached while its Victim is out", agent_id, pend[t].line_addr));
        victim_state[agent_id].delete(pend[t].line_addr);
        victim_data[agent_id].delete(pend[t].line_addr);
        pend[t].data_src = int'(HOME_ID);
        finish(t, GS_I);
      end
      RSP_ERR: begin
        if (!pend[t].valid) begin
          tb_error($sformatf("agent %0d: RSP_ERR for idle txn %0d", agent_id, t));
          return;
        end
        tb_check(slice_of(pend[t].line_addr) != slice_id_t'(knob_slice) || class_of(pend[t].opcode
                 ) == CLS_IO || malformed(t), $sformatf(
                 "agent %0d: RSP_ERR for %s of line %h of this slice",
                 agent_id,
                 pend[t].opcode.name(),
                 pend[t].line_addr
                 ));
        // a malformed atomic is answered once its line is written back
        if (malformed(t))
          tb_check(pend[t].pulled, $sformatf(
                   "agent %0d: RSP_ERR for malformed atomic line %h before its DATA_PULL",
                   agent_id,
                   pend[t].line_addr
                   ));
        tb_check(rsp_home_txn(r) == '0, "RSP_ERR with a home txn");
        pend[t].data_src = -2;
        finish(t, GS_I);
      end
      default: begin
        tb_error($sformatf("agent %0d: unexpected %s from home", agent_id, r.opcode.name()));
      end
    endcase
  endfunction

  // Retry path
  function automatic void take_retry(retry_msg_t m);
    int t;
    int oldest;
    if (m.opcode == RTY_RETRY_ACK) begin
      t = int'(m.txn);
      if (!pend[t].valid || pend[t].waiting_grant) begin
        tb_error($sformatf("agent %0d: RetryAck for txn %0d not in flight", agent_id, t));
        return;
      end
      tb_check(!pend[t].sent_granted, $sformatf(
               "agent %0d: request txn %0d sent with a granted credit was retried", agent_id, t));
      tb_check(m.cls == class_of(pend[t].opcode), $sformatf(
               "agent %0d: RetryAck class %0d for txn %0d", agent_id, m.cls, t));
      pend[t].waiting_grant = 1;
      pend[t].retry_cycle   = tb_cycle;
      req_log[pend[t].rec].retries++;
      if (early_grants[m.cls] > 0) begin
        early_grants[m.cls]--;
        use_grant(t);
      end
    end else begin
      tb_check(m.txn == '0, "CreditGrant with a nonzero txn");
      oldest = -1;
      for (int i = 0; i < 256; i++) begin
        if (pend[i].valid && pend[i].waiting_grant && class_of(
                pend[i].opcode
            ) == m.cls && (oldest < 0 || pend[i].retry_cycle < pend[oldest].retry_cycle))
          oldest = i;
      end
      // the fabric keeps no order, so the grant may come before its RETRY_ACK
      if (oldest < 0) begin
        early_grants[m.cls]++;
        return;
      end
      use_grant(oldest);
    end
  endfunction

  // Spend a grant taken for retried request t, or redirect it to a request the home refuses
  function automatic void use_grant(int t);
    bad_kind_e kind;
    line_addr_t line_addr;
    bit sent;
    pend[t].waiting_grant = 0;
    if (grant_redirects[agent_id] <= 0 || class_of(pend[t].opcode) != CLS_COH) begin
      send_req(t, 1'b1);
      return;
    end
    // every second one is for another slice, whose entry must come back at once
    case (bad_issued % 6)
      1: kind = BAD_ATOMIC_OP;
      3: kind = BAD_ATOMIC_ALIGN;
      5: kind = BAD_OPCODE;
      default: kind = BAD_OTHER_SLICE;
    endcase
    line_addr = make_line(bad_issued % SF_SETS, 40 + agent_id + 32 * (bad_issued / SF_SETS),
                          (kind == BAD_OTHER_SLICE) ? (knob_slice + 1 + bad_issued % 15) % 16 : -1);
    case (kind)
      BAD_ATOMIC_OP:
      sent = issue(REQ_ATOMIC, line_addr, atomic_op_e'(3'd7), 1'b0, 0, '0, '0, 1'b1);
      BAD_ATOMIC_ALIGN:
      sent = issue(REQ_ATOMIC, line_addr, ATM_ADD, 1'b0, 0, '0, '0, 1'b1, 3'(1 + bad_issued % 7));
      BAD_OPCODE: sent = issue(REQ_IO_READ, line_addr, ATM_ADD, 1'b0, 0, '0, '0, 1'b1);
      default: sent = issue(REQ_READ_SHARED, line_addr, ATM_ADD, 1'b0, 0, '0, '0, 1'b1);
    endcase
    if (!sent) begin
      send_req(t, 1'b1);
      return;
    end
    bad_issued++;
    grant_redirects[agent_id]--;
    bad_sent[agent_id][kind]++;
    send_req(t, kind == BAD_OPCODE);
  endfunction

  // A snoop changes the copy wherever it is, in the cache or in the victim buffer
  function automatic void set_copy(line_addr_t line_addr, grant_state_e state, line_data_t data);
    if (victim_state[agent_id].exists(line_addr)) begin
      if (state == GS_I) begin
        victim_state[agent_id].delete(line_addr);
        victim_data[agent_id].delete(line_addr);
      end else begin
        victim_state[agent_id][line_addr] = state;
        victim_data[agent_id][line_addr]  = data;
      end
    end else begin
      set_agent_state(agent_id, line_addr, state, data);
    end
  endfunction

  // Snoops are answered from the cache or the victim buffer
  function automatic void take_snp(snp_msg_t s);
    grant_state_e state;
    line_data_t data;
    agent_txn_t home_txn;
    logic [1:0] poison;
    int key;
    state = copy_of(agent_id, s.line_addr);
    // a test may spoil the dirty line this snoop makes us send
    poison = '0;
    if (state == GS_M && answer_poison[agent_id].exists(s.line_addr)) begin
      poison = answer_poison[agent_id][s.line_addr];
      answer_poison[agent_id].delete(s.line_addr);
    end
    if (agent_data[agent_id].exists(s.line_addr)) data = agent_data[agent_id][s.line_addr];
    else if (victim_data[agent_id].exists(s.line_addr)) data = victim_data[agent_id][s.line_addr];
    else data = '0;
    home_txn = agent_txn_t'(s.home_txn);
    if (s.opcode inside {SNP_FWD_SHARED, SNP_FWD_UNIQUE, SNP_FWD_ONCE}) begin
      if (!(state inside {GS_E, GS_M})) begin
        tb_error(
            $sformatf(
            "agent %0d: %s for line %h held %s", agent_id, s.opcode.name(), s.line_addr, state.name()
            ));
        return;
      end
      // the requester checks what we forward against the line as it is now
      key = rec_key(int'(s.req_agent), s.req_txn);
      if (req_open.exists(key)) begin
        req_log[req_open[key]].have_snapshot = 1;
        req_log[req_open[key]].snapshot = golden_read(s.line_addr);
      end
      tb_check(data == golden_read(s.line_addr), $sformatf(
               "agent %0d: owned line %h differs from the last write", agent_id, s.line_addr));
    end
    case (s.opcode)
      SNP_FWD_SHARED: begin
        tb_check(s.state == GS_S, $sformatf("agent %0d: FwdShared grants %s", agent_id, s.state.name()
                 ));
        send_line(s.req_agent, DAT_FWD_DATA, s.req_txn, s.home_txn, GS_S, s.ack_cnt, data, poison);
        if (state == GS_M)
          send_line(HOME_ID, DAT_SNP_RESP_DATA, home_txn, s.home_txn, GS_S, '0, data, poison);
        else send_rsp(HOME_ID, RSP_SNP_RESP, home_txn, s.home_txn, GS_S);
        set_copy(s.line_addr, GS_S, data);
      end
      SNP_FWD_UNIQUE: begin
        set_copy(s.line_addr, GS_I, '0);
        send_line(s.req_agent, DAT_FWD_DATA, s.req_txn, s.home_txn, (state == GS_M) ? GS_M : GS_E,
                  s.ack_cnt, data, poison);
        send_rsp(HOME_ID, RSP_SNP_RESP, home_txn, s.home_txn, GS_I);
      end
      SNP_FWD_ONCE: begin
        send_line(s.req_agent, DAT_FWD_DATA, s.req_txn, s.home_txn, GS_I, s.ack_cnt, data, poison);
        send_rsp(HOME_ID, RSP_SNP_RESP, home_txn, s.home_txn, state);
      end
      SNP_INV: begin
        tb_check(state inside {GS_I, GS_S}, $sformatf(
                 "agent %0d: Inv for line %h held %s", agent_id, s.line_addr, state.name()));
        set_copy(s.line_addr, GS_I, '0);
        send_rsp(s.req_agent, RSP_INV_ACK, s.req_txn, s.home_txn, GS_I);
      end
      SNP_INV_WB: begin
        set_copy(s.line_addr, GS_I, '0);
        if (state == GS_M)
          send_line(HOME_ID, DAT_SNP_RESP_DATA, home_txn, s.home_txn, GS_I, '0, data, poison);
        else send_rsp(HOME_ID, RSP_SNP_RESP, home_txn, s.home_txn, GS_I);
      end
      default: tb_error($sformatf("agent %0d: unknown snoop opcode %0d", agent_id, s.opcode));
    endcase
  endfunction

  // Store a random word into a line held E or M (not one in the victim buffer)
  function automatic bit store(line_addr_t line_addr, logic [63:0] value);
    grant_state_e state;
    line_data_t data;
    int w;
    state = state_of(agent_id, line_addr);
    if (!(state inside {GS_E, GS_M}) || line_txn.exists(line_addr)) return 0;
    if (value == '0) value = {$urandom, $urandom};
    w = $urandom_range(7);
    data = agent_data[agent_id][line_addr];
    data[w*64+:64] = value;
    golden_mem[line_addr] = data;
    set_agent_state(agent_id, line_addr, GS_M, data);
    stores++;
    return 1;
  endfunction

  function automatic bit evict(line_addr_t line_addr);
    grant_state_e state;
    line_data_t   data;
    state = state_of(agent_id, line_addr);
    if (state == GS_I) return 1;
    if (line_txn.exists(line_addr)) return 0;
    data = agent_data[agent_id][line_addr];
    if (!issue((state == GS_M) ? REQ_VICTIM_DIRTY : REQ_VICTIM_CLEAN, line_addr)) return 0;
    set_agent_state(agent_id, line_addr, GS_I, '0);
    victim_state[agent_id][line_addr] = state;
    victim_data[agent_id][line_addr]  = data;
    return 1;
  endfunction

  function automatic line_addr_t held_line();
    line_addr_t held[$];
    foreach (agent_state[agent_id][l]) held.push_back(l);
    return held[$urandom_range(held.size()-1)];
  endfunction

  // Capacity eviction of a random cached line that has no request in flight
  function automatic void evict_random();
    line_addr_t held[$];
    foreach (agent_state[agent_id][l]) if (!line_txn.exists(l)) held.push_back(l);
    if (held.size() == 0) return;
    void'(evict(held[$urandom_range(held.size()-1)]));
  endfunction

  // Commands from the test, in order
  function automatic void run_commands();
    tb_cmd_t c;
    bit done;
    if (agent_cmd_q[agent_id].size() == 0) return;
    c = agent_cmd_q[agent_id][0];
    if (c.cycle > tb_cycle) return;
    done = 0;
    case (c.kind)
      CMD_REQ:
      done = issue(c.opcode, c.line_addr, c.atomic_op, c.fixed, c.word, c.value, c.compare);
      CMD_STORE: begin
        // a store waits for the agent's own request; a line it holds neither E nor M is skipped
        if (!line_txn.exists(c.line_addr) && !(state_of(agent_id, c.line_addr) inside {GS_E, GS_M}))
        begin
          $display("[%0t] agent %0d skips a store to line %h held %s", $time, agent_id, c.line_addr,
                   state_of(agent_id, c.line_addr).name());
          done = 1;
        end else begin
          done = store(c.line_addr, c.value);
        end
      end
      CMD_DROP: begin
        // silent drop of a shared copy; the directory keeps listing us
        if (!line_txn.exists(c.line_addr)) begin
          if (state_of(agent_id, c.line_addr) == GS_S) set_agent_state(agent_id, c.line_addr, GS_I, '0);
          done = 1;
        end
      end
      CMD_EVICT: done = evict(c.line_addr);
      default:   done = 1;
    endcase
    if (done) void'(agent_cmd_q[agent_id].pop_front());
  endfunction

  // Random traffic over a small pool of lines
  function automatic void run_random();
    line_addr_t line_addr;
    grant_state_e state;
    int n;
    if (agent_id >= knob_rnd_agents || issued_random >= knob_rnd_reqs) return;
    if (tb_cycle < next_random || agent_outstanding[agent_id] -
        (knob_rnd_out_reads != 0 ? agent_victims_open[agent_id] : 0) >= knob_rnd_max_out)
      return;
    n = issued_random * NUM_CACHE_AGENTS + agent_id;
    if (knob_en_victim != 0 && knob_rnd_capacity != 0 && agent_state[agent_id].size() >= knob_rnd_capacity) begin
      evict_random();
      next_random = tb_cycle + $urandom_range(knob_rnd_gap_max);
      return;
    end
    if (knob_rnd_fresh != 0) line_addr = make_line(n % SF_SETS, 100 + n / SF_SETS);
    else if (knob_rnd_reuse_pct != 0 && agent_state[agent_id].size() != 0 &&
             $urandom_range(99) < knob_rnd_reuse_pct)
      line_addr = held_line();
    else line_addr = random_line($urandom_range(knob_rnd_lines - 1));
    if (line_txn.exists(line_addr)) return;
    state = state_of(agent_id, line_addr);
    case (state)
      GS_I: begin
        if (knob_en_atomic != 0 && $urandom_range(99) < knob_rnd_atomic_pct) begin
          if (issue(REQ_ATOMIC, line_addr, atomic_op_e'($urandom_range(6)))) issued_random++;
        end else if (issue(
                ($urandom_range(
                    99
                ) < knob_rnd_ru_pct) ? REQ_READ_UNIQUE : REQ_READ_SHARED,
                line_addr
            )) begin
          issued_random++;
        end
      end
      GS_S: begin
        if (knob_en_victim != 0 && $urandom_range(99) < knob_rnd_evict_pct) begin
          void'(evict(line_addr));
        end else if ($urandom_range(99) < knob_rnd_ru_pct) begin
          if (issue(
                  (knob_en_upgrade != 0 && $urandom_range(
                      99
                  ) < knob_rnd_upgrade_pct) ? REQ_UPGRADE : REQ_READ_UNIQUE,
                  line_addr
              ))
            issued_random++;
        end
      end
      default: begin
        if (knob_en_victim != 0 && $urandom_range(99) < knob_rnd_evict_pct) void'(evict(line_addr));
        else void'(store(line_addr, '0));
      end
    endcase
    next_random = tb_cycle + $urandom_range(knob_rnd_gap_max);
  endfunction

  function automatic void random_store();
    line_addr_t held[$];
    if (knob_rnd_store_pct == 0 || $urandom_range(99) >= knob_rnd_store_pct) return;
    foreach (agent_state[agent_id][l])
    if (agent_state[agent_id][l] inside {GS_E, GS_M} && !line_txn.exists(l)) held.push_back(l);
    if (held.size() == 0) return;
    void'(store(held[$urandom_range(held.size()-1)], '0));
  endfunction

  function automatic void step(bit rst_n);
    if (!rst_n) begin
      clear_model();
    end else begin
      tb_msg_t m;
      while (fab_to_agent_q[agent_id].size() > 0) begin
        m = fab_to_agent_q[agent_id].pop_front();
        case (m.ch)
          CH_DAT:   take_dat(m.dat);
          CH_RSP:   take_rsp(m.rsp);
          CH_SNP:   take_snp(m.snp);
          CH_RETRY: take_retry(m.retry);
          default:  tb_error($sformatf("agent %0d: request delivered to an agent", agent_id));
        endcase
      end
      for (int t = 0; t < 256; t++) if (pend[t].valid) try_complete(t);
      run_commands();
      run_random();
      random_store();
    end
  endfunction

endclass

module wf_tb_cache_agent (
    input logic clk,
    input logic rst_n,
    input int   agent_id
);

  wf_tb_cache_model model = new();

  always @(posedge clk) begin
    model.agent_id = agent_id;
    model.step(rst_n);
  end

endmodule
