// Fabric model between the agents and the home
module wf_tb_fabric
  import wf_pkg::*;
  import wf_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic                   fab_home_req_valid,
    output req_msg_t               fab_home_req,
    input  logic     [NUM_CLS-1:0] home_fab_req_crd,
    output logic                   fab_home_rsp_valid,
    output rsp_msg_t               fab_home_rsp,
    input  logic                   home_fab_rsp_crd,
    output logic                   fab_home_dat_valid,
    output dat_msg_t               fab_home_dat,
    input  logic                   home_fab_dat_crd,

    input  logic       home_fab_snp_valid,
    input  snp_msg_t   home_fab_snp,
    output logic       fab_home_snp_crd,
    input  logic       home_fab_rsp_valid,
    input  rsp_msg_t   home_fab_rsp,
    output logic       fab_home_rsp_crd,
    input  logic       home_fab_dat_valid,
    input  dat_msg_t   home_fab_dat,
    output logic       fab_home_dat_crd,
    input  logic       home_fab_retry_valid,
    input  retry_msg_t home_fab_retry,
    output logic       fab_home_retry_ready
);

  typedef struct {
    tb_msg_t msg;
    int      src;
    int      dst;
    longint  made;
    longint  ready;
  } flit_t;

  // outbound channels of the home: SNP, RSP, DAT
  localparam int OUT_SNP = 0;
  localparam int OUT_RSP = 1;
  localparam int OUT_DAT = 2;

  flit_t req_q[NUM_AGENTS][$];
  int req_next_agent;
  flit_t to_home[3][$];
  int hold_to_beats[NUM_AGENTS];
  flit_t to_agent[$];
  longint path_last[int];

  // Holds set by a test. COMP_ACKs to the home wait while comp_ack_hold is set, except for the
  // next comp_ack_pass of them, an I/O write waits while its agent's req_hold_seq names its
  // io_seq, an agent's WR_DATA beats wait while its wr_data_hold is set, and granted resends of a
  // REQ class wait while its resend_hold is set.
  bit comp_ack_hold;
  int comp_ack_pass;
  int req_hold_seq[NUM_AGENTS];
  bit wr_data_hold[NUM_AGENTS];
  bit resend_hold[NUM_CLS];

  // COMP_ACKs and Victims of the agents with pair_held set wait in the fabric. Each cycle the
  // next agent of pair_order that has both ready, with a credit for each, sends them together.
  bit pair_held[NUM_AGENTS];
  int pair_order[$];

  // A test can have the next WR_DATA beat 0 of agent repeat_agent reach the home twice. The
  // repeat carries repeat_data and arrives repeat_after cycles after the beat, and the agent's
  // beat 1 arrives one cycle after the repeat.
  int repeat_agent;
  int repeat_after;
  beat_data_t repeat_data;

  int req_crd[NUM_CLS];
  int req_crd_pulses[NUM_CLS];
  int rsp_crd;
  int dat_crd;
  int out_held[3];
  int out_owed[3];
  int out_depth[3];
  longint rst_release;
  bit out_started;
  bit retry_ready_q;
  bit retry_offered;
  retry_msg_t retry_last;
  logic [2:0] crd_pulse_q;

  // Statistics for the tests
  longint req_sent_count;
  longint retry_ack_count;
  longint credit_grant_count;
  longint fwd_count;
  longint inv_count;
  longint invwb_count;
  longint rsp_err_count;
  longint snp_sent_count;
  longint dat_out_valid_cycles;
  longint req_crd_first_cycle;
  longint rsp_crd_full_cycle;
  longint dat_crd_full_cycle;
  bit dat_beat0[int];
  int out_max_held[3];
  int out_max_inflight[3];

  function automatic int chan_hold(int agent, int ch);
    int extra;
    extra = fab_hold_next[agent][ch];
    fab_hold_next[agent][ch] = 0;
    return extra;
  endfunction

  // Held messages to an agent: the two beats of a data message wait together
  function automatic int hold_to(int agent, int ch);
    int extra;
    extra = fab_hold_to[agent][ch];
    if (ch != int'(CH_DAT) || hold_to_beats[agent] == 1) begin
      fab_hold_to[agent][ch] = 0;
      hold_to_beats[agent]   = 0;
    end else if (extra != 0) begin
      hold_to_beats[agent] = 1;
    end
    return extra;
  endfunction

  function automatic int snp_resp_delay(tb_msg_t m);
    if (m.ch == CH_RSP && m.rsp.opcode == RSP_SNP_RESP) return knob_fab_snp_resp_delay;
    if (m.ch == CH_DAT && m.dat.opcode == DAT_SNP_RESP_DATA) return knob_fab_snp_resp_delay;
    return 0;
  endfunction

  function automatic int resend_delay(tb_msg_t m);
    if (m.ch != CH_REQ || !m.req.granted || knob_fab_resend_max == 0) return 0;
    return $urandom_range(knob_fab_resend_max);
  endfunction

  function automatic longint pick_ready(int src, int dst, int ch, int extra);
    longint ready;
    int key;
    int low;
    int high;
    low  = knob_fab_delay_min;
    high = knob_fab_delay_max;
    if (ch == int'(CH_REQ) && knob_fab_req_delay_max >= 0) begin
      low  = knob_fab_req_delay_min;
      high = knob_fab_req_delay_max;
    end
    if (ch == int'(CH_RETRY) && knob_fab_retry_delay_max >= 0) begin
      low  = knob_fab_retry_delay_min;
      high = knob_fab_retry_delay_max;
    end
    ready = tb_cycle + 1 + $urandom_range(high, low) + extra;
    key   = (src * 64 + dst) * 8 + ch;
    if (knob_fab_reorder == 0 && path_last.exists(key) && path_last[key] > ready)
      ready = path_last[key];
    path_last[key] = ready;
    return ready;
  endfunction

  function automatic int msg_dst(tb_msg_t m);
    case (m.ch)
      CH_REQ:  return int'(HOME_ID);
      CH_RSP:  return int'(m.rsp.tgt);
      CH_DAT:  return int'(m.dat.tgt);
      CH_SNP:  return int'(m.snp.tgt);
      default: return int'(m.retry.tgt);
    endcase
  endfunction

  // A granted resend counts as made when its agent queues it, after the resend delay
  function automatic void take_from_agents();
    tb_msg_t m;
    flit_t f;
    int dst;
    int resend;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      while (agent_to_fab_q[a].size() > 0) begin
        m = agent_to_fab_q[a].pop_front();
        dst = msg_dst(m);
        resend = resend_delay(m);
        f.msg = m;
        f.src = a;
        f.dst = dst;
        f.made = tb_cycle + resend;
        f.ready = pick_ready(a, dst, int'(m.ch), chan_hold(a, int'(m.ch)) + snp_resp_delay(m) + resend);
        fab_inflight++;
        if (dst == int'(HOME_ID)) begin
          case (m.ch)
            CH_REQ:  req_q[a].push_back(f);
            CH_RSP:  to_home[1].push_back(f);
            default: to_home[2].push_back(f);
          endcase
        end else if (dst < NUM_AGENTS) begin
          to_agent.push_back(f);
        end else begin
          tb_error($sformatf("fabric: agent %0d sent %s to unknown target %0d", a, m.ch.name(), dst
                   ));
          fab_inflight--;
        end
      end
    end
  endfunction

  function automatic void take_from_home(tb_msg_t m, int dst, int out_ch);
    flit_t f;
    if (out_ch >= 0) begin
      if (out_held[out_ch] == 0)
        tb_error($sformatf("fabric: home sent %s with no credit", m.ch.name()));
      else out_held[out_ch]--;
    end
    if (dst >= NUM_AGENTS) begin
      tb_error($sformatf("fabric: home sent %s to unknown agent %0d", m.ch.name(), dst));
      if (out_ch >= 0) out_owed[out_ch]++;
      return;
    end
    f.msg = m;
    f.src = int'(HOME_ID);
    f.dst = dst;
    f.made = tb_cycle;
    f.ready = pick_ready(int'(HOME_ID), dst, int'(m.ch),
                         (m.ch == CH_SNP) ? chan_hold(dst, CH_SNP) : hold_to(dst, int'(m.ch)));
    fab_inflight++;
    to_agent.push_back(f);
  endfunction

  // Home-side service order, for the chain and contention checks
  function automatic void note_service(int agent, agent_txn_t txn);
    int key;
    int idx;
    key = rec_key(agent, txn);
    if (!req_open.exists(key)) return;
    idx = req_open[key];
    if (req_log[idx].service_index >= 0) return;
    if (!req_log[idx].have_snapshot) begin
      req_log[idx].have_snapshot = 1;
      req_log[idx].snapshot = golden_read(req_log[idx].line_addr);
    end
    if (!line_services.exists(req_log[idx].line_addr)) line_services[req_log[idx].line_addr] = 0;
    req_log[idx].service_index = line_services[req_log[idx].line_addr];
    req_log[idx].service_cycle = tb_cycle;
    line_services[req_log[idx].line_addr]++;
  endfunction

  function automatic void note_req_sent(req_msg_t req);
    int key;
    int idx;
    line_addr_t line_addr;
    key = rec_key(int'(req.src), req.txn);
    if (!req_open.exists(key)) return;
    idx = req_open[key];
    line_addr = req_log[idx].line_addr;
    if (!line_services.exists(line_addr)) line_services[line_addr] = 0;
    if (req_log[idx].sends == 0) begin
      req_log[idx].first_send_cycle = tb_cycle + 1;
      req_log[idx].services_at_send = line_services[line_addr];
    end
    req_log[idx].send_cycle = tb_cycle + 1;
    req_log[idx].services_at_accept = line_services[line_addr];
    req_log[idx].sends++;
    line_arrivals[line_addr].push_back(idx);
  endfunction

  function automatic bit hold_active(int out_ch, longint cycle = tb_cycle + 1);
    return knob_fab_hold_chan == out_ch && cycle >= rst_release + knob_fab_hold_start &&
        cycle < rst_release + knob_fab_hold_start + knob_fab_hold_len;
  endfunction

  function automatic bit pair_member(flit_t f);
    if (f.msg.ch == CH_RSP) return f.msg.rsp.opcode == RSP_COMP_ACK;
    return f.msg.ch == CH_REQ && f.msg.req.opcode inside {REQ_VICTIM_CLEAN, REQ_VICTIM_DIRTY};
  endfunction

  function automatic bit pair_ready(int agent);
    bit ack;
    bit victim;
    ack = 0;
    victim = 0;
    foreach (to_home[1][i])
    if (to_home[1][i].src == agent && pair_member(
            to_home[1][i]
        ) && to_home[1][i].ready <= tb_cycle + 1)
      ack = 1;
    foreach (req_q[agent][i])
    if (pair_member(req_q[agent][i]) && req_q[agent][i].ready <= tb_cycle + 1) victim = 1;
    return ack && victim && rsp_crd > 0 && req_crd[CLS_VICTIM] > 0;
  endfunction

  function automatic bit held_by_test(flit_t f);
    if (pair_held[f.src] && pair_member(f)) return 1;
    if (f.msg.ch == CH_RSP && f.msg.rsp.opcode == RSP_COMP_ACK)
      return comp_ack_hold && comp_ack_pass == 0;
    if (f.msg.ch == CH_REQ && f.msg.req.granted && resend_hold[class_of(f.msg.req.opcode)])
      return 1;
    if (f.msg.ch == CH_REQ && f.msg.req.opcode inside {REQ_IO_WRITE, REQ_IO_WRITE_PARTIAL})
      return req_hold_seq[f.src] == int'(f.msg.req.io_seq);
    if (f.msg.ch == CH_DAT && f.msg.dat.opcode == DAT_WR_DATA) return wr_data_hold[f.src];
    return 0;
  endfunction

  function automatic bit req_sendable(flit_t f);
    if (f.ready > tb_cycle + 1) return 0;
    if (held_by_test(f)) return 0;
    return req_crd[class_of(f.msg.req.opcode)] != 0;
  endfunction

  // One agent's next request, a granted resend ahead of the agent's newer ones
  function automatic int pick_agent_req(int agent);
    int cands[$];
    int granted[$];
    for (int i = 0; i < req_q[agent].size(); i++) begin
      if (!req_sendable(req_q[agent][i])) continue;
      if (req_q[agent][i].msg.req.granted) granted.push_back(i);
      else cands.push_back(i);
    end
    if (granted.size() > 0) cands = granted;
    if (cands.size() == 0) return -1;
    if (knob_fab_reorder == 0) return cands[0];
    return cands[$urandom_range(cands.size()-1)];
  endfunction

  // Of the requests ready with a credit, the one made first over every agent, or the first of the
  // granted resends only. Ties go to the agent next in round-robin order.
  function automatic int pick_oldest(bit resends_only, output int agent);
    int a;
    int idx;
    idx = -1;
    for (int k = 0; k < NUM_AGENTS; k++) begin
      a = (req_next_agent + k) % NUM_AGENTS;
      for (int i = 0; i < req_q[a].size(); i++) begin
        if (resends_only && !req_q[a][i].msg.req.granted) continue;
        if (!req_sendable(req_q[a][i])) continue;
        if (idx < 0 || req_q[a][i].made < req_q[agent][idx].made) begin
          agent = a;
          idx = i;
        end
      end
    end
    return idx;
  endfunction

  // The agents with a request ready and a credit for it take the port in the order of
  // knob_fab_req_order
  function automatic int pick_req(output int agent);
    int a;
    int idx;
    idx = -1;
    if (knob_fab_req_order == FAB_ORDER_OLDEST) idx = pick_oldest(0, agent);
    else if (knob_fab_req_order == FAB_ORDER_RESENDS) idx = pick_oldest(1, agent);
    for (int k = 0; k < NUM_AGENTS && idx < 0; k++) begin
      a = (req_next_agent + k) % NUM_AGENTS;
      idx = pick_agent_req(a);
      if (idx >= 0) agent = a;
    end
    if (idx < 0) return -1;
    if (knob_fab_idle_pct > 0 && $urandom_range(99) < knob_fab_idle_pct) return -1;
    req_next_agent = (agent + 1) % NUM_AGENTS;
    return idx;
  endfunction

  // Pick one RSP or DAT flit ready for the home, honouring its credits
  function automatic int pick_to_home(int ch);
    int cands[$];
    for (int i = 0; i < to_home[ch].size(); i++) begin
      if (to_home[ch][i].ready > tb_cycle + 1) continue;
      if (held_by_test(to_home[ch][i])) continue;
      if (ch == 1) begin
        if (rsp_crd == 0) continue;
      end else begin
        if (dat_crd == 0) continue;
      end
      cands.push_back(i);
      if (knob_fab_reorder == 0) break;
    end
    if (cands.size() == 0) return -1;
    if (knob_fab_idle_pct > 0 && $urandom_range(99) < knob_fab_idle_pct) return -1;
    return cands[$urandom_range(cands.size()-1)];
  endfunction

  // The repeat and the held beat 1 of a beat 0 that reaches the home in cycle `at`
  function automatic void repeat_beat(flit_t beat, longint at);
    flit_t copy;
    copy = beat;
    copy.msg.dat.data = repeat_data;
    copy.ready = at + repeat_after;
    to_home[2].push_back(copy);
    fab_inflight++;
    foreach (to_home[2][i])
    if (to_home[2][i].src == beat.src && to_home[2][i].msg.dat.opcode == DAT_WR_DATA &&
        to_home[2][i].msg.dat.txn == beat.msg.dat.txn && to_home[2][i].msg.dat.beat == 1'b1 &&
        to_home[2][i].ready <= copy.ready)
      to_home[2][i].ready = copy.ready + 1;
    repeat_agent = -1;
  endfunction

  function automatic void clear_holds();
    comp_ack_hold = 0;
    comp_ack_pass = 0;
    foreach (req_hold_seq[a]) req_hold_seq[a] = -1;
    foreach (wr_data_hold[a]) wr_data_hold[a] = 0;
    foreach (resend_hold[c]) resend_hold[c] = 0;
    foreach (pair_held[a]) pair_held[a] = 0;
    pair_order.delete();
    repeat_agent = -1;
  endfunction

  task automatic reset_model();
    for (int c = 0; c < 3; c++) begin
      to_home[c].delete();
      out_held[c] = 0;
      out_owed[c] = 0;
    end
    foreach (req_q[a]) req_q[a].delete();
    req_next_agent = 0;
    to_agent.delete();
    path_last.delete();
    foreach (hold_to_beats[a]) hold_to_beats[a] = 0;
    for (int c = 0; c < NUM_CLS; c++) req_crd[c] = 0;
    for (int c = 0; c < NUM_CLS; c++) req_crd_pulses[c] = 0;
    rsp_crd = 0;
    dat_crd = 0;
    rsp_crd_full_cycle = -1;
    dat_crd_full_cycle = -1;
    dat_beat0.delete();
    out_started = 0;
    rst_release = tb_cycle + 1;
    clear_holds();
    for (int c = 0; c < 3; c++) out_max_held[c] = 0;
    for (int c = 0; c < 3; c++) out_max_inflight[c] = 0;
    fab_home_req_valid <= 1'b0;
    fab_home_rsp_valid <= 1'b0;
    fab_home_dat_valid <= 1'b0;
    crd_pulse_q <= '0;
    retry_ready_q = 1'b1;
    retry_offered = 0;
    fab_home_retry_ready <= 1'b1;
  endtask

  function automatic int knob_fab_depth(int c);
    case (c)
      OUT_SNP: return knob_fab_snp_depth;
      OUT_RSP: return knob_fab_rsp_depth;
      default: return knob_fab_dat_depth;
    endcase
  endfunction

  assign fab_home_snp_crd = crd_pulse_q[OUT_SNP];
  assign fab_home_rsp_crd = crd_pulse_q[OUT_RSP];
  assign fab_home_dat_crd = crd_pulse_q[OUT_DAT];

  initial begin
    req_sent_count = 0;
    retry_ack_count = 0;
    credit_grant_count = 0;
    fwd_count = 0;
    inv_count = 0;
    invwb_count = 0;
    rsp_err_count = 0;
    snp_sent_count = 0;
    dat_out_valid_cycles = 0;
    req_crd_first_cycle = -1;
    clear_holds();
    for (int c = 0; c < 3; c++) out_max_held[c] = 0;
    for (int c = 0; c < 3; c++) out_max_inflight[c] = 0;
  end

  always @(posedge clk) begin
    // Nothing may be offered or taken while the slice is in reset
    if (!rst_n || dut_was_in_reset()) begin
      if (|home_fab_req_crd || home_fab_rsp_crd || home_fab_dat_crd)
        tb_error("fabric: home returned an inbound credit during reset");
      if (home_fab_snp_valid || home_fab_rsp_valid || home_fab_dat_valid || home_fab_retry_valid)
        tb_error("fabric: home sent a message during reset");
    end
    if (!rst_n) begin
      reset_model();
    end else if (!dut_may_take()) begin
      take_from_agents();
    end else begin
      if (tb_rst_edges == 1) rst_release = tb_cycle + 1;
      for (int c = 0; c < 3; c++) out_depth[c] = knob_fab_depth(c);

      // Inbound credits from the home
      for (int c = 0; c < NUM_CLS; c++) begin
        if (home_fab_req_crd[c]) begin
          req_crd[c]++;
          req_crd_pulses[c]++;
          if (req_crd_first_cycle < 0) req_crd_first_cycle = tb_cycle;
          tb_check(req_crd[c] <= REQ_Q_DEPTH, $sformatf(
                   "fabric: REQ class %0d credits %0d exceed queue depth", c, req_crd[c]));
        end
      end
      if (home_fab_rsp_crd) begin
        rsp_crd++;
        tb_check(rsp_crd <= RSP_IN_DEPTH, $sformatf("fabric: RSP credits %0d exceed depth", rsp_crd
                 ));
        if (rsp_crd == RSP_IN_DEPTH && rsp_crd_full_cycle < 0) rsp_crd_full_cycle = tb_cycle;
      end
      if (home_fab_dat_crd) begin
        dat_crd++;
        tb_check(dat_crd <= DAT_IN_DEPTH, $sformatf("fabric: DAT credits %0d exceed depth", dat_crd
                 ));
        if (dat_crd == DAT_IN_DEPTH && dat_crd_full_cycle < 0) dat_crd_full_cycle = tb_cycle;
      end

      // Outbound messages from the home
      if (home_fab_snp_valid) begin
        tb_msg_t m;
        m.ch  = CH_SNP;
        m.snp = home_fab_snp;
        snp_sent_count++;
        if (home_fab_snp.opcode inside {SNP_FWD_SHARED, SNP_FWD_UNIQUE, SNP_FWD_ONCE}) begin
          fwd_count++;
          note_service(int'(home_fab_snp.req_agent), home_fab_snp.req_txn);
        end
        if (home_fab_snp.opcode == SNP_INV) inv_count++;
        if (home_fab_snp.opcode == SNP_INV_WB) invwb_count++;
        take_from_home(m, int'(home_fab_snp.tgt), OUT_SNP);
      end
      if (home_fab_rsp_valid) begin
        tb_msg_t m;
        m.ch  = CH_RSP;
        m.rsp = home_fab_rsp;
        if (home_fab_rsp.opcode == RSP_ERR) rsp_err_count++;
        take_from_home(m, int'(home_fab_rsp.tgt), OUT_RSP);
      end
      if (home_fab_dat_valid) begin
        tb_msg_t m;
        m.ch  = CH_DAT;
        m.dat = home_fab_dat;
        dat_out_valid_cycles++;
        // the home sends beat 0 of a line before beat 1
        begin
          int key;
          key = int'(home_fab_dat.tgt) * 256 + int'(home_fab_dat.txn);
          if (home_fab_dat.beat == 1'b0) begin
            tb_check(
                !dat_beat0.exists(key), $sformatf(
                "fabric: second beat 0 to agent %0d txn %0d", home_fab_dat.tgt, home_fab_dat.txn));
            dat_beat0[key] = 1;
          end else begin
            tb_check(dat_beat0.exists(key), $sformatf(
                     "fabric: beat 1 to agent %0d txn %0d before its beat 0",
                     home_fab_dat.tgt,
                     home_fab_dat.txn
                     ));
            dat_beat0.delete(key);
          end
        end
        if (home_fab_dat.opcode == DAT_COMP_DATA)
          note_service(int'(home_fab_dat.tgt), home_fab_dat.txn);
        take_from_home(m, int'(home_fab_dat.tgt), OUT_DAT);
      end
      if (home_fab_retry_valid && retry_ready_q) begin
        tb_msg_t m;
        m.ch = CH_RETRY;
        m.retry = home_fab_retry;
        if (home_fab_retry.opcode == RTY_RETRY_ACK) retry_ack_count++;
        else credit_grant_count++;
        take_from_home(m, int'(home_fab_retry.tgt), -1);
      end

      // messages of the home inside the fabric: with no credit lost this reaches the depth
      if (out_started)
        for (int c = 0; c < 3; c++)
        if (out_depth[c] - out_held[c] - out_owed[c] > out_max_inflight[c])
          out_max_inflight[c] = out_depth[c] - out_held[c] - out_owed[c];

      take_from_agents();

      // Deliver to agents; a delivered home message frees its fabric buffer
      for (int i = to_agent.size() - 1; i >= 0; i--) begin
        if (to_agent[i].ready <= tb_cycle + 1) begin
          fab_to_agent_q[to_agent[i].dst].push_back(to_agent[i].msg);
          if (to_agent[i].src == int'(HOME_ID)) begin
            case (to_agent[i].msg.ch)
              CH_SNP:  out_owed[OUT_SNP]++;
              CH_RSP:  out_owed[OUT_RSP]++;
              CH_DAT:  out_owed[OUT_DAT]++;
              default: ;
            endcase
          end
          to_agent.delete(i);
          fab_inflight--;
        end
      end

      // Outbound credits: the first batch after reset, then one per delivery
      if (!out_started && tb_cycle + 1 >= rst_release + knob_fab_crd_start) begin
        out_started = 1;
        for (int c = 0; c < 3; c++) out_owed[c] += out_depth[c];
      end
      begin
        logic [2:0] pulse;
        pulse = '0;
        for (int c = 0; c < 3; c++) begin
          if (out_owed[c] > 0 && !hold_active(
                  c
              ) && (knob_fab_crd_ret_max == 0 || $urandom_range(
                  knob_fab_crd_ret_max
              ) == 0)) begin
            out_owed[c]--;
            out_held[c]++;
            if (out_held[c] > out_max_held[c]) out_max_held[c] = out_held[c];
            pulse[c] = 1'b1;
          end
        end
        crd_pulse_q <= pulse;
      end

      // Inbound messages to the home, one per channel per cycle
      if (pair_order.size() > 0 && pair_ready(pair_order[0])) pair_held[pair_order.pop_front()] = 0;
      begin
        int idx;
        int agent;
        idx = pick_req(agent);
        if (idx >= 0) begin
          fab_home_req_valid <= 1'b1;
          fab_home_req <= req_q[agent][idx].msg.req;
          req_crd[class_of(req_q[agent][idx].msg.req.opcode)]--;
          note_req_sent(req_q[agent][idx].msg.req);
          req_sent_count++;
          req_q[agent].delete(idx);
          fab_inflight--;
        end else begin
          fab_home_req_valid <= 1'b0;
        end
        idx = pick_to_home(1);
        if (idx >= 0) begin
          if (comp_ack_hold && to_home[1][idx].msg.rsp.opcode == RSP_COMP_ACK) comp_ack_pass--;
          fab_home_rsp_valid <= 1'b1;
          fab_home_rsp <= to_home[1][idx].msg.rsp;
          rsp_crd--;
          to_home[1].delete(idx);
          fab_inflight--;
        end else begin
          fab_home_rsp_valid <= 1'b0;
        end
        idx = pick_to_home(2);
        if (idx >= 0) begin
          if (to_home[2][idx].msg.dat.opcode == DAT_WR_DATA) note_wr_data(to_home[2][idx].msg.dat);
          if (to_home[2][idx].src == repeat_agent &&
              to_home[2][idx].msg.dat.opcode == DAT_WR_DATA && to_home[2][idx].msg.dat.beat == 1'b0)
            repeat_beat(to_home[2][idx], tb_cycle + 1);
          fab_home_dat_valid <= 1'b1;
          fab_home_dat <= to_home[2][idx].msg.dat;
          dat_crd--;
          to_home[2].delete(idx);
          fab_inflight--;
        end else begin
          fab_home_dat_valid <= 1'b0;
        end
      end

      apply_merges();

      // A retry message stays offered, unchanged, until taken
      if (retry_offered && !dut_was_in_reset())
        tb_check(home_fab_retry_valid && home_fab_retry == retry_last, $sformatf(
                 "fabric: retry message to agent %0d withdrawn or changed before it was taken",
                 retry_last.tgt
                 ));
      retry_offered = home_fab_retry_valid && !retry_ready_q;
      retry_last = home_fab_retry;

      // Retry path backpressure
      retry_ready_q = ($urandom_range(99) < knob_fab_retry_ready_pct);
      fab_home_retry_ready <= retry_ready_q;
    end
  end

endmodule
