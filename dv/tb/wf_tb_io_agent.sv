// I/O agent: reads and full or partial line writes, no cache
module wf_tb_io_agent
  import wf_pkg::*;
  import wf_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input int   agent_id
);

  localparam int NUM_SLICES = 1 << SLICE_W;
  localparam int WRITE_WINDOW = int'(wf_cfg_pkg::IO_WRITE_WINDOW);

  typedef struct {
    bit          valid;
    req_opcode_e opcode;
    line_addr_t  line_addr;
    int          slice;
    int          rec;
    bit          sent_granted;
    bit          waiting_grant;
    longint      retry_cycle;
    bit [1:0]    beats;
    line_data_t  data;
    line_data_t  wdata;
    line_be_t    wbe;
    bit [1:0]    wpoison;
    bit          pulled;
    bit          poison;
    bit          comp_sent;
    io_seq_t     seq;
  } pending_t;

  pending_t pend[256];
  int free_txn[$];
  io_seq_t next_seq[NUM_SLICES];
  int writes_out[NUM_SLICES];
  int issued_random;
  longint next_random;
  int bad_issued;

  // What tests look at: read data per request record, and granted requests of other slices
  line_data_t read_data[int];
  int granted_other_slice;

  // A test can have the agent spend its next grants on new reads of another slice instead of
  // its retried requests, which it then sends again without a grant. The rules do not allow
  // this, and it is how a granted request for another slice reaches the home.
  int redirect_grants = 0;

  // CREDIT_GRANTs that overtook their RETRY_ACK in the fabric, per retry class
  int early_grants[NUM_RETRY_CLS];

  // Retry-path messages taken since reset, per retry class
  longint retry_acks_taken[NUM_RETRY_CLS];
  longint grants_taken[NUM_RETRY_CLS];

  // A test can keep the data of the write numbered hold_pull_seq until it clears the number
  int hold_pull_seq = -1;
  rsp_msg_t held_pulls[$];

  function automatic void clear_model();
    for (int t = 0; t < 256; t++) pend[t].valid = 0;
    foreach (early_grants[c]) early_grants[c] = 0;
    foreach (retry_acks_taken[c]) begin
      retry_acks_taken[c] = 0;
      grants_taken[c] = 0;
    end
    hold_pull_seq = -1;
    held_pulls.delete();
    free_txn.delete();
    for (int t = 0; t < 256; t++) free_txn.push_back(t);
    for (int s = 0; s < NUM_SLICES; s++) begin
      next_seq[s]   = '0;
      writes_out[s] = 0;
    end
    issued_random = 0;
    next_random = 0;
  endfunction

  initial begin
    clear_model();
    granted_other_slice = 0;
    bad_issued = 0;
  end

  function automatic bit is_write(req_opcode_e opcode);
    return opcode inside {REQ_IO_WRITE, REQ_IO_WRITE_PARTIAL};
  endfunction

  // I/O reads are retried and granted as a class of their own
  function automatic req_class_e retry_class(req_opcode_e opcode);
    return (opcode == REQ_IO_READ) ? CLS_IO_READ : class_of(opcode);
  endfunction

  function automatic void send_req(int t, bit granted);
    req_msg_t r;
    r = '0;
    r.opcode = pend[t].opcode;
    r.src = agent_id_t'(agent_id);
    r.txn = agent_txn_t'(t);
    r.addr = {pend[t].line_addr, {LINE_OFS_W{1'b0}}};
    r.io_seq = is_write(pend[t].opcode) ? pend[t].seq : '0;
    r.granted = granted;
    pend[t].sent_granted = granted;
    if (granted && pend[t].slice != knob_slice) granted_other_slice++;
    agent_send(agent_id, msg_req(r));
  endfunction

  // io_seq counts per slice, and the limit of 8 writes in flight is per slice too
  function automatic bit issue(req_opcode_e opcode, line_addr_t line_addr, line_data_t data,
                               line_be_t be, bit [1:0] poison = '0, bit granted = 0);
    int t;
    int slice;
    tb_rec_t rec;
    pending_t blank;
    slice = int'(slice_of(line_addr));
    if (free_txn.size() == 0 || (is_write(opcode) && writes_out[slice] >= WRITE_WINDOW)) return 0;
    t = free_txn.pop_front();
    pend[t] = blank;
    pend[t].valid = 1;
    pend[t].opcode = opcode;
    pend[t].line_addr = line_addr;
    pend[t].slice = slice;
    pend[t].wdata = (data == '0) ? {16{$urandom}} : data;
    pend[t].wbe = (opcode == REQ_IO_WRITE) ? '1 : ((be == '0) ? {$urandom, $urandom} : be);
    pend[t].wpoison = poison;
    if (is_write(opcode)) begin
      pend[t].seq = next_seq[slice];
      next_seq[slice]++;
      writes_out[slice]++;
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
    req_log.push_back(rec);
    pend[t].rec = req_log.size() - 1;
    req_open[rec_key(agent_id, agent_txn_t'(t))] = pend[t].rec;
    agent_outstanding[agent_id]++;
    send_req(t, granted);
    return 1;
  endfunction

  function automatic void finish(int t);
    int r;
    r = pend[t].rec;
    req_log[r].done = 1;
    req_log[r].complete_cycle = tb_cycle;
    req_log[r].poison = pend[t].poison;
    req_open.delete(rec_key(agent_id, agent_txn_t'(t)));
    if (is_write(pend[t].opcode)) writes_out[pend[t].slice]--;
    pend[t].valid = 0;
    free_txn.push_back(t);
    agent_outstanding[agent_id]--;
    tb_last_progress = tb_cycle;
    tb_completions++;
  endfunction

  function automatic void take_dat(dat_msg_t d);
    int t;
    line_data_t expected;
    t = int'(d.txn);
    if (!pend[t].valid || pend[t].opcode != REQ_IO_READ) begin
      tb_error($sformatf("io agent %0d: data for txn %0d not reading", agent_id, t));
      return;
    end
    tb_check(d.state == GS_I && d.ack_cnt == '0, $sformatf(
             "io agent %0d: read data granted %s with %0d acks", agent_id, d.state.name(), d.ack_cnt));
    tb_check(d.opcode == DAT_COMP_DATA ? d.src == HOME_ID : int'(d.src) < NUM_CACHE_AGENTS,
             $sformatf("io agent %0d: %s from %0d", agent_id, d.opcode.name(), d.src));
    if (pend[t].beats[d.beat]) tb_error($sformatf("io agent %0d: beat %0d twice", agent_id, d.beat));
    pend[t].beats[d.beat] = 1'b1;
    pend[t].data[d.beat*DATA_W+:DATA_W] = d.data;
    pend[t].poison |= d.poison;
    if (pend[t].beats == 2'b11) begin
      // the line as it was when the home or the owner sent it
      expected = req_log[pend[t].rec].have_snapshot ? req_log[pend[t].rec].snapshot :
          golden_read(pend[t].line_addr);
      read_data[pend[t].rec] = pend[t].data;
      if (expect_poison.exists(pend[t].line_addr)) begin
        tb_check(pend[t].poison, $sformatf(
                 "io agent %0d: line %h read without the expected poison", agent_id, pend[t].line_addr
                 ));
        expect_poison.delete(pend[t].line_addr);
      end else if (!pend[t].poison || knob_axi_rerr_pct == 0) begin
        tb_check(pend[t].data == expected && !pend[t].poison, $sformatf(
                 "io agent %0d: line %h read %h%s, expected %h",
                 agent_id,
                 pend[t].line_addr,
                 pend[t].data,
                 pend[t].poison ? " poisoned" : "",
                 expected
                 ));
      end
      finish(t);
    end
  endfunction

  function automatic void take_rsp(rsp_msg_t r);
    int t;
    t = int'(r.txn);
    case (r.opcode)
      RSP_DATA_PULL: begin
        tb_merge_t m;
        dat_msg_t  d;
        if (!pend[t].valid || !is_write(pend[t].opcode) || pend[t].pulled) begin
          tb_error($sformatf("io agent %0d: DataPull for txn %0d with no write waiting", agent_id, t));
          return;
        end
        if (int'(pend[t].seq) == hold_pull_seq) begin
          held_pulls.push_back(r);
          return;
        end
        pend[t].pulled = 1;
        m.rec = pend[t].rec;
        m.agent = agent_id;
        m.home_txn = rsp_home_txn(r);
        m.line_addr = pend[t].line_addr;
        m.atomic = 0;
        m.data = pend[t].wdata;
        m.be = pend[t].wbe;
        m.beats = '0;
        pending_merge.push_back(m);
        for (int b = 0; b < BEATS; b++) begin
          d = '0;
          d.src = agent_id_t'(agent_id);
          d.tgt = HOME_ID;
          d.opcode = DAT_WR_DATA;
          d.txn = agent_txn_t'(rsp_home_txn(r));
          d.beat = b[0];
          d.state = GS_I;
          d.poison = pend[t].wpoison[b];
          d.be = (pend[t].opcode == REQ_IO_WRITE) ? '1 : pend[t].wbe[b*BE_W+:BE_W];
          d.data = pend[t].wdata[b*DATA_W+:DATA_W];
          agent_send(agent_id, msg_dat(dat_with_home_txn(d, rsp_home_txn(r))));
        end
      end
      RSP_COMP: begin
        if (!pend[t].valid || !is_write(pend[t].opcode) || !pend[t].pulled) begin
          tb_error($sformatf("io agent %0d: Comp for txn %0d with no pulled write", agent_id, t));
          return;
        end
        // writes to one slice complete in sequence order; a Comp the slice sent was checked at its port
        for (int i = 0; i < 256; i++)
        if (!pend[t].comp_sent && pend[i].valid && is_write(
                pend[i].opcode
            ) && i != t && !pend[i].comp_sent && pend[i].slice == pend[t].slice &&
                io_seq_t'(pend[t].seq - pend[i].seq) < io_seq_t'(128))
          tb_error(
              $sformatf(
              "io agent %0d: Comp of write %0d before write %0d", agent_id, pend[t].seq, pend[i].seq));
        finish(t);
      end
      RSP_ERR: begin
        if (!pend[t].valid) begin
          tb_error($sformatf("io agent %0d: stray RSP_ERR", agent_id));
        end else begin
          tb_check(slice_of(pend[t].line_addr) != slice_id_t'(knob_slice) || class_of(pend[t].opcode
                   ) != CLS_IO, $sformatf(
                   "io agent %0d: RSP_ERR for %s of line %h of this slice",
                   agent_id,
                   pend[t].opcode.name(),
                   pend[t].line_addr
                   ));
          tb_check(rsp_home_txn(r) == '0, $sformatf("io agent %0d: RSP_ERR with a home txn", agent_id));
          req_log[pend[t].rec].data_src = -2;
          finish(t);
        end
      end
      default: tb_error($sformatf("io agent %0d: unexpected %s", agent_id, r.opcode.name()));
    endcase
  endfunction

  function automatic void take_retry(retry_msg_t m);
    int oldest;
    if (m.opcode == RTY_RETRY_ACK) begin
      retry_acks_taken[m.cls]++;
      if (!pend[m.txn].valid || pend[m.txn].waiting_grant) begin
        tb_error($sformatf("io agent %0d: RetryAck for txn %0d not in flight", agent_id, m.txn));
        return;
      end
      tb_check(!pend[m.txn].sent_granted, $sformatf("io agent %0d: granted request retried", agent_id
               ));
      tb_check(m.cls == retry_class(pend[m.txn].opcode), $sformatf(
               "io agent %0d: RetryAck class %0d for txn %0d", agent_id, m.cls, m.txn));
      pend[m.txn].waiting_grant = 1;
      pend[m.txn].retry_cycle   = tb_cycle;
      req_log[pend[m.txn].rec].retries++;
      if (early_grants[m.cls] > 0) begin
        early_grants[m.cls]--;
        use_grant(m.txn);
      end
    end else begin
      grants_taken[m.cls]++;
      tb_check(m.txn == '0, $sformatf("io agent %0d: CreditGrant with a nonzero txn", agent_id));
      oldest = -1;
      for (int i = 0; i < 256; i++)
      if (pend[i].valid && pend[i].waiting_grant && retry_class(pend[i].opcode) == m.cls &&
            (oldest < 0 || pend[i].retry_cycle < pend[oldest].retry_cycle))
        oldest = i;
      // the fabric keeps no order, so the grant may come before its RETRY_ACK
      if (oldest < 0) begin
        early_grants[m.cls]++;
        return;
      end
      use_grant(oldest);
    end
  endfunction

  function automatic void use_grant(int t);
    bad_kind_e kind;
    pend[t].waiting_grant = 0;
    // reads of another slice alternate with ReadShared, which an I/O agent may not send
    if (redirect_grants == 0 && grant_redirects[agent_id] > 0) begin
      kind = (bad_issued % 2 == 0) ? BAD_OTHER_SLICE : BAD_OPCODE;
      if (issue(
              (kind == BAD_OPCODE) ? REQ_READ_SHARED : REQ_IO_READ,
              make_line(bad_issued % 2048, 60 + agent_id + 32 * (bad_issued / 2048),
                        (kind == BAD_OPCODE) ? -1 : (knob_slice + 1 + bad_issued % 15) % 16),
              '0,
              '0,
              '0,
              1'b1
          )) begin
        bad_issued++;
        grant_redirects[agent_id]--;
        bad_sent[agent_id][kind]++;
        send_req(t, kind == BAD_OPCODE);
        return;
      end
    end
    if (redirect_grants > 0 && issue(
              REQ_IO_READ,
              make_line(2000 + redirect_grants, 9, (knob_slice + 1 + redirect_grants % 15) % 16),
              '0,
              '0,
              '0,
              1'b1
          )) begin
      redirect_grants--;
      send_req(t, 1'b0);
    end else begin
      send_req(t, 1'b1);
    end
  endfunction

  function automatic void run_random();
    line_addr_t line_addr;
    int kind;
    if (issued_random >= knob_rnd_io_reqs || tb_cycle < next_random) return;
    line_addr = make_line($urandom_range(knob_rnd_lines - 1) * 5, 3);
    kind = $urandom_range(2);
    if (issue(
            (kind == 0) ? REQ_IO_READ : (kind == 1) ? REQ_IO_WRITE : REQ_IO_WRITE_PARTIAL,
            line_addr,
            '0,
            '0
        ))
      issued_random++;
    next_random = tb_cycle + $urandom_range(knob_rnd_gap_max * 4);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_model();
    end else begin
      tb_msg_t m;
      while (fab_to_agent_q[agent_id].size() > 0) begin
        m = fab_to_agent_q[agent_id].pop_front();
        case (m.ch)
          CH_DAT:   take_dat(m.dat);
          CH_RSP:   take_rsp(m.rsp);
          CH_RETRY: take_retry(m.retry);
          default:  tb_error($sformatf("io agent %0d: unexpected %s", agent_id, m.ch.name()));
        endcase
      end
      while (hold_pull_seq < 0 && held_pulls.size() > 0) take_rsp(held_pulls.pop_front());
      // a command's value field carries the poison of each write beat
      if (agent_cmd_q[agent_id].size() > 0 && agent_cmd_q[agent_id][0].cycle <= tb_cycle) begin
        tb_cmd_t c;
        c = agent_cmd_q[agent_id][0];
        if (c.kind != CMD_REQ || issue(c.opcode, c.line_addr, c.io_data, c.io_be, c.value[1:0]))
          void'(agent_cmd_q[agent_id].pop_front());
      end
      if (knob_en_io != 0) run_random();
    end
  end


  // Comp order is checked where the slice sends it, because the fabric may reorder the RSP channel
  function automatic void comp_at_port(agent_txn_t txn);
    int t;
    t = int'(txn);
    if (!pend[t].valid || !is_write(pend[t].opcode)) return;
    for (int i = 0; i < 256; i++)
    if (pend[i].valid && is_write(
            pend[i].opcode
        ) && i != t && !pend[i].comp_sent && pend[i].slice == pend[t].slice &&
            io_seq_t'(pend[t].seq - pend[i].seq) < io_seq_t'(128))
      tb_error($sformatf(
               "io agent %0d: Comp of write %0d sent before write %0d", agent_id, pend[t].seq, pend[i].seq
               ));
    pend[t].comp_sent = 1;
  endfunction

endmodule
