// Self-test of the protocol reference model on hand-written message sequences
module tb_ref_model_selftest;
  import wf_pkg::*;
  import wf_tb_ref_model::*;

  localparam slice_id_t SLICE = 4'd3;
  localparam line_addr_t LINE_A = 42'h103;
  localparam line_addr_t LINE_B = 42'h2a3;
  localparam line_addr_t LINE_OTHER_SLICE = 42'h105;
  localparam line_data_t DATA_MEM = {16{32'ha5a5_0001}};
  localparam line_data_t DATA_DIRTY = {16{32'h0bad_cafe}};
  localparam line_data_t DATA_OTHER = {16{32'h1234_5678}};

  wf_ref_model model;
  int scenarios;
  int scenario_failures;

  // Stimulus helpers
  function automatic void start(bit sf = 1'b1);
    model = new(sf, SLICE);
  endfunction

  function automatic void at(longint cycle);
    model.now = cycle;
  endfunction

  function automatic addr_t pa(line_addr_t line, logic [2:0] word = 0);
    addr_t addr;
    addr = {line, 6'b0};
    addr[5:3] = word;
    return addr;
  endfunction

  function automatic void req(agent_id_t agent, req_opcode_e opcode, line_addr_t line,
                              agent_txn_t txn, bit granted = 0, logic [2:0] word = 0,
                              atomic_op_e atomic_op = ATM_ADD, io_seq_t io_seq = 0);
    req_msg_t m;
    m = '0;
    m.opcode = opcode;
    m.src = agent;
    m.txn = txn;
    m.addr = pa(line, word);
    m.atomic_op = atomic_op;
    m.io_seq = io_seq;
    m.granted = granted;
    model.on_req(m);
  endfunction

  function automatic dir_result_t result(
      trk_id_t trk, req_opcode_e opcode, agent_id_t agent, agent_txn_t txn, line_addr_t line,
      dir_state_e prev_state, agent_vec_t prev_vec, dir_state_e next_state, agent_vec_t next_vec,
      bit mem_data = 0, grant_state_e grant = GS_I, ack_cnt_t ack = 0, bit fwd = 0,
      snp_opcode_e fwd_opcode = SNP_FWD_SHARED, agent_id_t fwd_tgt = 0, agent_vec_t inv = '0,
      agent_vec_t invwb = '0, bit rsp = 0, rsp_opcode_e rsp_opcode = RSP_COMP_ACK, bit data_rsp = 0,
      bit pull = 0, bit compack = 0, bit mem_write = 0, bit holders_unknown = 0);
    dir_result_t r;
    r = '0;
    r.trk_id = trk;
    r.opcode = opcode;
    r.req_agent = agent;
    r.req_txn = txn;
    r.line_addr = line;
    r.hit = prev_state != DIR_I;
    r.prev_state = prev_state;
    r.prev_vec = prev_vec;
    r.next_state = next_state;
    r.next_vec = next_vec;
    r.mem_data = mem_data;
    r.grant_state = grant;
    r.ack_cnt = ack;
    r.fwd = fwd;
    r.fwd_opcode = fwd_opcode;
    r.fwd_tgt = fwd_tgt;
    r.inv_vec = inv;
    r.invwb_vec = invwb;
    r.rsp = rsp;
    r.rsp_opcode = rsp_opcode;
    r.data_rsp = data_rsp;
    r.pull = pull;
    r.compack = compack;
    r.mem_write = mem_write;
    r.holders_unknown = holders_unknown;
    return r;
  endfunction

  // Commits that several scenarios share
  function automatic void commit_miss(trk_id_t trk, req_opcode_e opcode, agent_id_t agent,
                                      agent_txn_t txn, line_addr_t line, bit wrong_next = 0);
    model.on_commit(result(
                    trk,
                    opcode,
                    agent,
                    txn,
                    line,
                    DIR_I,
                    '0,
                    wrong_next ? DIR_S : DIR_E,
                    agent_bit(agent),
                    .mem_data(1),
                    .grant(GS_E),
                    .data_rsp(1),
                    .compack(1)
                    ));
  endfunction

  function automatic void commit_fwd_shared(trk_id_t trk, agent_id_t agent, agent_txn_t txn,
                                            agent_id_t owner, bit owner_dirty);
    model.on_commit(result(
                    trk,
                    REQ_READ_SHARED,
                    agent,
                    txn,
                    LINE_A,
                    DIR_E,
                    agent_bit(owner),
                    DIR_S,
                    agent_bit(owner) | agent_bit(agent),
                    .grant(GS_S),
                    .fwd(1),
                    .fwd_opcode(SNP_FWD_SHARED),
                    .fwd_tgt(owner),
                    .compack(1),
                    .mem_write(owner_dirty)
                    ));
  endfunction

  function automatic void commit_upgrade(trk_id_t trk, agent_id_t agent, agent_txn_t txn,
                                         agent_vec_t prev_vec, bit acked);
    model.on_commit(result(
                    trk,
                    REQ_UPGRADE,
                    agent,
                    txn,
                    LINE_A,
                    DIR_E,
                    prev_vec,
                    DIR_E,
                    acked ? agent_bit(agent) : prev_vec,
                    .rsp(1),
                    .rsp_opcode(acked ? RSP_UPG_ACK : RSP_UPG_FAIL),
                    .compack(acked)
                    ));
  endfunction

  // ReadUnique of LINE_A from S{1,2}, invalidating the other sharers
  function automatic void commit_unique_from_shared(trk_id_t trk, agent_id_t agent, agent_txn_t txn,
                                                    ack_cnt_t ack, agent_vec_t inv);
    model.on_commit(result(
                    trk,
                    REQ_READ_UNIQUE,
                    agent,
                    txn,
                    LINE_A,
                    DIR_S,
                    16'h0006,
                    DIR_E,
                    agent_bit(agent),
                    .mem_data(1),
                    .grant(GS_E),
                    .ack(ack),
                    .inv(inv),
                    .data_rsp(1),
                    .compack(1)
                    ));
  endfunction

  // ReadShared of LINE_A with its holders unknown: every caching agent is written back, then E
  function automatic void commit_unknown_holders(trk_id_t trk, agent_id_t agent, agent_txn_t txn);
    model.on_commit(result(
                    trk,
                    REQ_READ_SHARED,
                    agent,
                    txn,
                    LINE_A,
                    DIR_I,
                    '0,
                    DIR_E,
                    agent_bit(agent),
                    .grant(GS_E),
                    .invwb(16'hffff),
                    .data_rsp(1),
                    .compack(1),
                    .holders_unknown(1)
                    ));
  endfunction

  function automatic void commit_io_write(trk_id_t trk, agent_txn_t txn, line_addr_t line);
    model.on_commit(result(
                    trk,
                    REQ_IO_WRITE,
                    16,
                    txn,
                    line,
                    DIR_I,
                    '0,
                    DIR_I,
                    '0,
                    .rsp(1),
                    .rsp_opcode(RSP_COMP),
                    .pull(1),
                    .mem_write(1)
                    ));
  endfunction

  function automatic void snp(agent_id_t tgt, snp_opcode_e opcode, line_addr_t line, trk_id_t trk,
                              agent_id_t req_agent, agent_txn_t req_txn, grant_state_e state = GS_I,
                              ack_cnt_t ack = 0);
    snp_msg_t s;
    s = '0;
    s.tgt = tgt;
    s.opcode = opcode;
    s.line_addr = line;
    s.home_txn = trk;
    s.req_agent = req_agent;
    s.req_txn = req_txn;
    s.state = state;
    s.ack_cnt = ack;
    model.on_snp(s);
  endfunction

  function automatic rsp_msg_t rsp(agent_id_t src, agent_id_t tgt, rsp_opcode_e opcode,
                                   agent_txn_t txn, trk_id_t home_txn = '0, ack_cnt_t ack = 0,
                                   grant_state_e state = GS_I);
    rsp_msg_t r;
    r = '0;
    r.src = src;
    r.tgt = tgt;
    r.opcode = opcode;
    r.txn = txn;
    r.home_txn = home_txn;
    r.state = state;
    r.ack_cnt = ack;
    return r;
  endfunction

  function automatic void rsp_out(agent_id_t tgt, rsp_opcode_e opcode, agent_txn_t txn,
                                  trk_id_t home_txn, ack_cnt_t ack = 0, grant_state_e state = GS_I);
    model.on_rsp_out(rsp(HOME_ID, tgt, opcode, txn, home_txn, ack, state));
  endfunction

  function automatic void rsp_in(agent_id_t src, rsp_opcode_e opcode, agent_txn_t txn);
    model.on_rsp_in(rsp(src, HOME_ID, opcode, txn));
  endfunction

  function automatic dat_line_t dat(agent_id_t src, agent_id_t tgt, dat_opcode_e opcode,
                                    agent_txn_t txn, grant_state_e state, ack_cnt_t ack,
                                    line_data_t data, line_be_t be = '1, logic [1:0] poison = '0,
                                    trk_id_t home_txn = '0);
    dat_line_t d;
    d.src = src;
    d.tgt = tgt;
    d.opcode = opcode;
    d.txn = txn;
    d.home_txn = home_txn;
    d.state = state;
    d.ack_cnt = ack;
    d.poison = poison;
    d.be = be;
    d.data = data;
    return d;
  endfunction

  function automatic void data_out(agent_id_t tgt, agent_txn_t txn, trk_id_t home_txn,
                                   grant_state_e state, ack_cnt_t ack, line_data_t data,
                                   logic [1:0] poison = '0);
    model.on_dat_out(dat(HOME_ID, tgt, DAT_COMP_DATA, txn, state, ack, data, '1, poison, home_txn));
  endfunction

  function automatic void data_in(agent_id_t src, dat_opcode_e opcode, agent_txn_t txn,
                                  line_data_t data, line_be_t be = '1, logic [1:0] poison = '0);
    model.on_dat_in(dat(src, HOME_ID, opcode, txn, GS_I, 0, data, be, poison));
  endfunction

  function automatic wf_ref_read ar(line_addr_t line);
    return model.on_axi_ar(line);
  endfunction

  // A line write on AXI with the WUSER poison of its beats
  function automatic void mem_write(line_addr_t line, line_data_t data, logic [1:0] wuser = '0);
    model.on_axi_aw(line);
    model.on_axi_write(line, data, '1);
    model.on_axi_wuser(line, wuser);
  endfunction

  // Memory data, then COMP_DATA granting E and the requester's CompAck
  function automatic void serve_from_memory(wf_ref_read rd, agent_id_t agent, agent_txn_t txn,
                                            trk_id_t trk, longint cycle, line_data_t data = DATA_MEM);
    at(cycle);
    model.on_axi_r(rd, data, '0);
    at(cycle + 2);
    data_out(agent, txn, trk, GS_E, 0, data);
    at(cycle + 10);
    rsp_in(agent, RSP_COMP_ACK, trk);
  endfunction

  // Every caching agent is sent INV_WB from `first` on and answers from `answered` on
  function automatic void broadcast(trk_id_t trk, agent_id_t req_agent, agent_txn_t req_txn,
                                    longint first, longint answered);
    for (int a = 0; a < NUM_CACHE_AGENTS; a++) begin
      at(first + longint'(a));
      snp(agent_id_t'(a), SNP_INV_WB, LINE_A, trk, req_agent, req_txn);
    end
    for (int a = 0; a < NUM_CACHE_AGENTS; a++) begin
      at(answered + longint'(a));
      rsp_in(agent_id_t'(a), RSP_SNP_RESP, trk);
    end
  endfunction

  // Outcome of one scenario
  function automatic bit has_text(string s, string part);
    if (part.len() == 0) return 1'b1;
    for (int i = 0; i + part.len() <= s.len(); i++)
    if (s.substr(i, i + part.len() - 1) == part) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void expect_errors(string scenario, int count, string text = "");
    bit ok;
    model.final_check();
    ok = model.errors.size() == count;
    if (count > 0 && ok) ok = has_text(model.errors[0], text);
    scenarios++;
    if (!ok) begin
      scenario_failures++;
      $display(
          "SELFTEST FAIL %s: expected %0d errors (first containing \"%s\"), model reported %0d",
          scenario, count, text, model.errors.size());
      foreach (model.errors[i]) $display("    %s", model.errors[i]);
    end else begin
      $display("selftest ok   %s (%0d errors, %0d checks)", scenario, count, model.checks);
    end
  endfunction

  // ReadShared to an invalid line, granted E from memory
  function automatic void read_shared_miss(bit wrong_next, bit wrong_data, bit skip_ack,
                                           bit ack_agent_txn = 0, trk_id_t home_txn_sent = 9);
    wf_ref_read rd;
    start();
    at(0);
    req(1, REQ_READ_SHARED, LINE_A, 5);
    at(3);
    rd = ar(LINE_A);
    at(5);
    commit_miss(9, REQ_READ_SHARED, 1, 5, LINE_A, wrong_next);
    at(20);
    model.on_axi_r(rd, DATA_MEM, '0);
    at(22);
    data_out(1, 5, home_txn_sent, GS_E, 0, wrong_data ? DATA_OTHER : DATA_MEM);
    at(30);
    if (!skip_ack) rsp_in(1, RSP_COMP_ACK, ack_agent_txn ? 5 : 9);
  endfunction

  // Agent 2's ReadShared of LINE_A at cycle 40, committed as entry 10 and forwarded to owner 1
  function automatic wf_ref_read read_forwarded(bit owner_dirty);
    wf_ref_read rd;
    at(40);
    req(2, REQ_READ_SHARED, LINE_A, 6);
    at(43);
    rd = ar(LINE_A);
    at(45);
    commit_fwd_shared(10, 2, 6, 1, owner_dirty);
    at(46);
    snp(1, SNP_FWD_SHARED, LINE_A, 10, 2, 6, GS_S, 0);
    return rd;
  endfunction

  // Build S{1,2} on LINE_A: agent 1 reads (E), agent 2 reads and agent 1 is forwarded to
  function automatic void build_shared(bit owner_dirty, bit skip_owner_resp,
                                       logic [1:0] owner_poison = '0);
    wf_ref_read rd;
    read_shared_miss(0, 0, 0);
    rd = read_forwarded(owner_dirty);
    at(50);
    if (!skip_owner_resp) begin
      if (owner_dirty) data_in(1, DAT_SNP_RESP_DATA, 10, DATA_DIRTY, '1, owner_poison);
      else rsp_in(1, RSP_SNP_RESP, 10);
    end
    at(52);
    rsp_in(2, RSP_COMP_ACK, 10);
    at(60);
    model.on_axi_r(rd, DATA_MEM, '0);
  endfunction

  // ReadUnique by agent 3 from S{1,2}: Inv to 1 and 2, two acks
  function automatic void read_unique_shared(ack_cnt_t ack_sent, bit skip_inv2, bit extra_inv4,
                                             bit twice_data);
    wf_ref_read rd;
    build_shared(0, 0);
    at(70);
    req(3, REQ_READ_UNIQUE, LINE_A, 7);
    at(73);
    rd = ar(LINE_A);
    at(75);
    commit_unique_from_shared(11, 3, 7, 2, 16'h0006);
    at(76);
    snp(1, SNP_INV, LINE_A, 11, 3, 7);
    at(77);
    if (!skip_inv2) snp(2, SNP_INV, LINE_A, 11, 3, 7);
    if (extra_inv4) snp(4, SNP_INV, LINE_A, 11, 3, 7);
    at(90);
    model.on_axi_r(rd, DATA_MEM, '0);
    at(92);
    data_out(3, 7, 11, GS_E, ack_sent, DATA_MEM);
    if (twice_data) data_out(3, 7, 11, GS_E, ack_sent, DATA_MEM);
    at(100);
    rsp_in(3, RSP_COMP_ACK, 11);
  endfunction

  // Dirty owner on FwdShared: its line must reach memory, with the poison of its answer on WUSER
  function automatic void fwd_shared_dirty(bit wrong_write, bit no_write,
                                           logic [1:0] owner_poison = '0,
                                           logic [1:0] wuser = '0);
    build_shared(1, 0, owner_poison);
    if (!no_write) begin
      at(70);
      mem_write(LINE_A, wrong_write ? DATA_OTHER : DATA_DIRTY, wuser);
      at(90);
      model.on_axi_b(LINE_A);
    end
  endfunction

  // A later request commits while the earlier one still waits for its CompAck
  function automatic void commit_while_busy();
    wf_ref_read rd;
    read_shared_miss(0, 0, 1);
    rd = read_forwarded(0);
    at(50);
    rsp_in(1, RSP_SNP_RESP, 10);
    rsp_in(1, RSP_COMP_ACK, 9);
    at(52);
    rsp_in(2, RSP_COMP_ACK, 10);
    model.on_axi_r(rd, DATA_MEM, '0);
  endfunction

  // Victim crossing a forward: agent 1 evicts its dirty line while agent 2's ReadUnique is
  // forwarded to it, so the Victim finds itself stale
  function automatic void victim_crossing_forward(bit pull_stale);
    wf_ref_read rd;
    read_shared_miss(0, 0, 0);
    at(40);
    req(1, REQ_VICTIM_DIRTY, LINE_A, 8);
    req(2, REQ_READ_UNIQUE, LINE_A, 6);
    at(43);
    rd = ar(LINE_A);
    at(45);
    model.on_commit(result(
                    10,
                    REQ_READ_UNIQUE,
                    2,
                    6,
                    LINE_A,
                    DIR_E,
                    16'h0002,
                    DIR_E,
                    16'h0004,
                    .grant(GS_E),
                    .fwd(1),
                    .fwd_opcode(SNP_FWD_UNIQUE),
                    .fwd_tgt(1),
                    .compack(1)
                    ));
    at(46);
    snp(1, SNP_FWD_UNIQUE, LINE_A, 10, 2, 6, GS_E, 0);
    at(50);
    rsp_in(1, RSP_SNP_RESP, 10);
    at(52);
    rsp_in(2, RSP_COMP_ACK, 10);
    model.on_axi_r(rd, DATA_MEM, '0);
    at(60);
    model.on_commit(result(
                    12,
                    REQ_VICTIM_DIRTY,
                    1,
                    8,
                    LINE_A,
                    DIR_E,
                    16'h0004,
                    DIR_E,
                    16'h0004,
                    .rsp(1),
                    .rsp_opcode(RSP_VIC_ACK),
                    .pull(pull_stale),
                    .mem_write(pull_stale)
                    ));
    at(61);
    if (pull_stale) rsp_out(1, RSP_DATA_PULL, 8, 12);
    rsp_out(1, RSP_VIC_ACK, 8, 12);
  endfunction

  // Upgrade losing to another agent's invalidation
  function automatic void upgrade_loses(bit wrongly_acked);
    wf_ref_read rd;
    build_shared(0, 0);
    at(70);
    req(2, REQ_READ_UNIQUE, LINE_A, 7);
    req(1, REQ_UPGRADE, LINE_A, 9);
    at(73);
    rd = ar(LINE_A);
    at(75);
    commit_unique_from_shared(11, 2, 7, 1, 16'h0002);
    at(76);
    snp(1, SNP_INV, LINE_A, 11, 2, 7);
    at(90);
    model.on_axi_r(rd, DATA_MEM, '0);
    at(92);
    data_out(2, 7, 11, GS_E, 1, DATA_MEM);
    at(100);
    rsp_in(2, RSP_COMP_ACK, 11);
    at(110);
    commit_upgrade(13, 1, 9, 16'h0004, wrongly_acked);
    at(111);
    if (wrongly_acked) begin
      rsp_out(1, RSP_UPG_ACK, 9, 13, 0, GS_E);
      at(120);
      rsp_in(1, RSP_COMP_ACK, 13);
    end else begin
      rsp_out(1, RSP_UPG_FAIL, 9, 13);
    end
  endfunction

  // Two speculative reads for one chain head
  function automatic void double_speculative_read();
    wf_ref_read rd;
    wf_ref_read rd2;
    start();
    at(0);
    req(1, REQ_READ_SHARED, LINE_B, 5);
    at(3);
    rd = ar(LINE_B);
    at(4);
    rd2 = ar(LINE_B);
    at(5);
    commit_miss(9, REQ_READ_SHARED, 1, 5, LINE_B);
    at(20);
    model.on_axi_r(rd2, DATA_MEM, '0);
    serve_from_memory(rd, 1, 5, 9, 20);
  endfunction

  // Retry, credit grant and the granted reissue
  function automatic void retry_then_grant(bit retry_granted);
    wf_ref_read rd;
    start();
    at(0);
    req(4, REQ_READ_UNIQUE, LINE_B, 1);
    at(1);
    model.on_retry('{opcode: RTY_RETRY_ACK, tgt: 5'd4, txn: 8'd1, cls: CLS_COH});
    at(10);
    model.on_retry('{opcode: RTY_CREDIT_GRANT, tgt: 5'd4, txn: 8'd0, cls: CLS_COH});
    at(12);
    req(4, REQ_READ_UNIQUE, LINE_B, 1, 1);
    if (retry_granted) begin
      at(13);
      model.on_retry('{opcode: RTY_RETRY_ACK, tgt: 5'd4, txn: 8'd1, cls: CLS_COH});
      return;
    end
    at(15);
    rd = ar(LINE_B);
    at(17);
    commit_miss(3, REQ_READ_UNIQUE, 4, 1, LINE_B);
    at(30);
    model.on_axi_r(rd, DATA_MEM, 2'b10);
    at(31);
    data_out(4, 1, 3, GS_E, 0, DATA_MEM, 2'b10);
    at(40);
    rsp_in(4, RSP_COMP_ACK, 3);
  endfunction

  // Two ReadShareds of LINE_A that commit in the other order than they arrived. The later one
  // may pass the earlier when either is agent 1's granted resend, and not when both are new.
  function automatic void class_order(bit granted, bit resend_first = 0);
    wf_ref_read rd;
    wf_ref_read rd2;
    agent_id_t first_agent;
    agent_txn_t first_txn;
    agent_id_t second_agent;
    agent_txn_t second_txn;
    start();
    at(0);
    if (granted) begin
      req(1, REQ_READ_SHARED, LINE_A, 5);
      at(1);
      model.on_retry('{opcode: RTY_RETRY_ACK, tgt: 5'd1, txn: 8'd5, cls: CLS_COH});
      at(2);
      if (!resend_first) req(2, REQ_READ_SHARED, LINE_A, 6);
      at(3);
      model.on_retry('{opcode: RTY_CREDIT_GRANT, tgt: 5'd1, txn: 8'd0, cls: CLS_COH});
      at(4);
      req(1, REQ_READ_SHARED, LINE_A, 5, 1);
      if (resend_first) req(2, REQ_READ_SHARED, LINE_A, 6);
    end else begin
      req(2, REQ_READ_SHARED, LINE_A, 6);
      at(4);
      req(1, REQ_READ_SHARED, LINE_A, 5);
    end
    first_agent = resend_first ? 2 : 1;
    first_txn = resend_first ? 6 : 5;
    second_agent = resend_first ? 1 : 2;
    second_txn = resend_first ? 5 : 6;
    at(6);
    rd = ar(LINE_A);
    at(8);
    commit_miss(9, REQ_READ_SHARED, first_agent, first_txn, LINE_A);
    serve_from_memory(rd, first_agent, first_txn, 9, 20);
    at(43);
    rd2 = ar(LINE_A);
    at(45);
    commit_fwd_shared(10, second_agent, second_txn, first_agent, 0);
    at(46);
    snp(first_agent, SNP_FWD_SHARED, LINE_A, 10, second_agent, second_txn, GS_S, 0);
    at(50);
    rsp_in(first_agent, RSP_SNP_RESP, 10);
    at(52);
    rsp_in(second_agent, RSP_COMP_ACK, 10);
    at(60);
    model.on_axi_r(rd2, DATA_MEM, '0);
  endfunction

  // Wrong slice: the request is answered with an error and never committed
  function automatic void wrong_slice(bit committed);
    start();
    at(0);
    req(1, REQ_READ_SHARED, LINE_OTHER_SLICE, 2);
    at(2);
    if (committed) commit_miss(1, REQ_READ_SHARED, 1, 2, LINE_OTHER_SLICE);
    rsp_out(1, RSP_ERR, 2, 0);
  endfunction

  // Atomic add to an invalid line: operand pulled, old value returned, sum written. The sum's
  // beat keeps the poison of the line read, and so does the other beat.
  function automatic void atomic_add(bit wrong_sum, logic [1:0] read_poison = '0,
                                     logic [1:0] wuser = '0);
    wf_ref_read rd;
    line_data_t operand;
    line_data_t written;
    start();
    at(0);
    req(5, REQ_ATOMIC, LINE_B, 3, 0, 6, ATM_ADD);
    at(3);
    rd = ar(LINE_B);
    at(5);
    model.on_commit(result(
                    20,
                    REQ_ATOMIC,
                    5,
                    3,
                    LINE_B,
                    DIR_I,
                    '0,
                    DIR_I,
                    '0,
                    .mem_data(1),
                    .grant(GS_I),
                    .pull(1),
                    .data_rsp(1),
                    .mem_write(1)
                    ));
    at(6);
    rsp_out(5, RSP_DATA_PULL, 3, 20);
    at(10);
    operand = '0;
    operand[63:0] = 64'd7;
    data_in(5, DAT_WR_DATA, 20, operand);
    at(25);
    model.on_axi_r(rd, DATA_MEM, read_poison);
    at(27);
    data_out(5, 3, 20, GS_I, 0, DATA_MEM, read_poison);
    at(30);
    // word 6 of DATA_MEM is 64'ha5a50001_a5a50001, plus 7
    written = DATA_MEM;
    written[6*64+:64] = wrong_sum ? 64'ha5a5_0001_a5a5_0009 : 64'ha5a5_0001_a5a5_0008;
    mem_write(LINE_B, written, wuser);
    at(40);
    model.on_axi_b(LINE_B);
  endfunction

  // Two atomic adds on one line, the second queued behind the first. The first reads the line
  // twice, the second time after the second atomic arrived but before the first sum exists, so
  // only the second atomic's own read, after the first write's B, holds its old line.
  function automatic void atomic_after_atomic(bit stale_base);
    wf_ref_read rd;
    wf_ref_read extra;
    wf_ref_read own;
    line_data_t operand;
    line_data_t first;
    line_data_t second;
    start(0);
    at(0);
    req(5, REQ_ATOMIC, LINE_B, 3, 0, 6, ATM_ADD);
    at(1);
    req(6, REQ_ATOMIC, LINE_B, 4, 0, 6, ATM_ADD);
    at(3);
    rd = ar(LINE_B);
    at(5);
    model.on_commit(result(20, REQ_ATOMIC, 5, 3, LINE_B, DIR_I, '0, DIR_I, '0, .mem_data(1),
                           .grant(GS_I), .pull(1), .data_rsp(1), .mem_write(1)));
    at(6);
    rsp_out(5, RSP_DATA_PULL, 3, 20);
    at(8);
    extra = ar(LINE_B);
    at(10);
    operand = '0;
    operand[63:0] = 64'd7;
    data_in(5, DAT_WR_DATA, 20, operand);
    at(25);
    model.on_axi_r(rd, DATA_MEM, '0);
    at(26);
    model.on_axi_r(extra, DATA_MEM, '0);
    at(27);
    data_out(5, 3, 20, GS_I, 0, DATA_MEM);
    at(30);
    first = DATA_MEM;
    first[6*64+:64] = 64'ha5a5_0001_a5a5_0008;
    mem_write(LINE_B, first);
    at(40);
    model.on_axi_b(LINE_B);

    at(45);
    own = ar(LINE_B);
    at(50);
    model.on_commit(result(21, REQ_ATOMIC, 6, 4, LINE_B, DIR_I, '0, DIR_I, '0, .mem_data(1),
                           .grant(GS_I), .pull(1), .data_rsp(1), .mem_write(1)));
    at(51);
    rsp_out(6, RSP_DATA_PULL, 4, 21);
    at(55);
    operand[63:0] = 64'd2;
    data_in(6, DAT_WR_DATA, 21, operand);
    at(70);
    model.on_axi_r(own, first, '0);
    at(72);
    data_out(6, 4, 21, GS_I, 0, first);
    at(75);
    second = first;
    second[6*64+:64] = stale_base ? 64'ha5a5_0001_a5a5_0003 : 64'ha5a5_0001_a5a5_000a;
    mem_write(LINE_B, second);
    at(85);
    model.on_axi_b(LINE_B);
  endfunction

  // Atomic on a line owned clean elsewhere: the old line is read after the owner's answer
  function automatic void atomic_on_owned(bit early_read);
    wf_ref_read rd;
    wf_ref_read rd2;
    line_data_t operand;
    line_data_t written;
    read_shared_miss(0, 0, 0);
    at(40);
    req(2, REQ_ATOMIC, LINE_A, 6, 0, 0, ATM_SWAP);
    at(43);
    rd = ar(LINE_A);
    at(45);
    model.on_commit(result(
                    10,
                    REQ_ATOMIC,
                    2,
                    6,
                    LINE_A,
                    DIR_E,
                    16'h0002,
                    DIR_I,
                    '0,
                    .grant(GS_I),
                    .invwb(16'h0002),
                    .pull(1),
                    .data_rsp(1),
                    .mem_write(1)
                    ));
    at(46);
    snp(1, SNP_INV_WB, LINE_A, 10, 2, 6);
    rsp_out(2, RSP_DATA_PULL, 6, 10);
    at(50);
    operand = '0;
    operand[63:0] = 64'h1111_2222_3333_4444;
    data_in(2, DAT_WR_DATA, 10, operand);
    at(52);
    rsp_in(1, RSP_SNP_RESP, 10);
    at(55);
    model.on_axi_r(rd, DATA_MEM, '0);
    if (!early_read) begin
      at(60);
      rd2 = ar(LINE_A);
      at(70);
      model.on_axi_r(rd2, DATA_MEM, '0);
    end
    at(75);
    written = DATA_MEM;
    written[63:0] = operand[63:0];
    mem_write(LINE_A, written);
    at(76);
    data_out(2, 6, 10, GS_I, 0, DATA_MEM);
    at(80);
    model.on_axi_b(LINE_A);
  endfunction

  // An agent reuses a txn id once it has its data, before its CompAck reaches the home
  function automatic void txn_reuse(bit before_data);
    wf_ref_read rd;
    wf_ref_read rd2;
    start();
    at(0);
    req(1, REQ_READ_SHARED, LINE_A, 5);
    at(3);
    rd = ar(LINE_A);
    at(5);
    commit_miss(9, REQ_READ_SHARED, 1, 5, LINE_A);
    at(20);
    model.on_axi_r(rd, DATA_MEM, '0);
    if (!before_data) begin
      at(22);
      data_out(1, 5, 9, GS_E, 0, DATA_MEM);
    end
    at(25);
    req(1, REQ_READ_UNIQUE, LINE_B, 5);
    at(28);
    rd2 = ar(LINE_B);
    at(30);
    commit_miss(3, REQ_READ_UNIQUE, 1, 5, LINE_B);
    at(31);
    rsp_in(1, RSP_COMP_ACK, 9);
    serve_from_memory(rd2, 1, 5, 3, 40, DATA_OTHER);
  endfunction

  // Upgrade from the recorded owner is acknowledged with no invalidation
  function automatic void upgrade_from_owner();
    read_shared_miss(0, 0, 0);
    at(40);
    req(1, REQ_UPGRADE, LINE_A, 7);
    at(45);
    commit_upgrade(12, 1, 7, 16'h0002, 1);
    at(46);
    rsp_out(1, RSP_UPG_ACK, 7, 12, 0, GS_E);
    at(50);
    rsp_in(1, RSP_COMP_ACK, 12);
  endfunction

  // I/O writes of one agent to two lines complete in sequence order
  function automatic void io_writes_in_order(bit swapped);
    start();
    at(0);
    req(16, REQ_IO_WRITE, LINE_A, 1, .io_seq(0));
    req(16, REQ_IO_WRITE, LINE_B, 2, .io_seq(1));
    at(5);
    commit_io_write(30, 1, LINE_A);
    at(6);
    commit_io_write(31, 2, LINE_B);
    rsp_out(16, RSP_DATA_PULL, 1, 30);
    at(7);
    rsp_out(16, RSP_DATA_PULL, 2, 31);
    at(12);
    data_in(16, DAT_WR_DATA, 30, DATA_OTHER);
    data_in(16, DAT_WR_DATA, 31, DATA_DIRTY);
    at(15);
    mem_write(LINE_A, DATA_OTHER);
    mem_write(LINE_B, DATA_DIRTY);
    at(40);
    model.on_axi_b(LINE_A);
    model.on_axi_b(LINE_B);
    if (swapped) begin
      rsp_out(16, RSP_COMP, 2, 31);
      rsp_out(16, RSP_COMP, 1, 30);
    end else begin
      rsp_out(16, RSP_COMP, 1, 30);
      rsp_out(16, RSP_COMP, 2, 31);
    end
  endfunction

  // A caching agent may not send an I/O opcode
  function automatic void io_opcode_from_cache_agent(bit served);
    wf_ref_read rd;
    start();
    at(0);
    req(2, REQ_IO_READ, LINE_A, 4);
    if (served) begin
      at(3);
      rd = ar(LINE_A);
      at(5);
      model.on_commit(
          result(1, REQ_IO_READ, 2, 4, LINE_A, DIR_I, '0, DIR_I, '0, .mem_data(1), .data_rsp(1)));
      at(20);
      model.on_axi_r(rd, DATA_MEM, '0);
      at(22);
      data_out(2, 4, 1, GS_I, 0, DATA_MEM);
    end else begin
      at(2);
      rsp_out(2, RSP_ERR, 4, 0);
    end
  endfunction

  // Injected double-bit error. Agent 1's ReadShared installs line A and its entry takes the
  // error, so the next lookup of A finds its holders unknown: every caching agent is written
  // back before the grant, and the data comes from a read issued after the last answer.
  function automatic void holders_unknown(bit injected, bit early_data);
    wf_ref_read rd;
    wf_ref_read rd2;
    start();
    if (injected) model.ue_armed = 1;
    at(0);
    req(1, REQ_READ_SHARED, LINE_A, 5);
    at(3);
    rd = ar(LINE_A);
    at(5);
    commit_miss(9, REQ_READ_SHARED, 1, 5, LINE_A);
    serve_from_memory(rd, 1, 5, 9, 20);

    at(40);
    req(2, REQ_READ_SHARED, LINE_A, 6);
    at(43);
    rd = ar(LINE_A);
    at(45);
    commit_unknown_holders(10, 2, 6);
    broadcast(10, 2, 6, 46, 70);
    at(60);
    model.on_axi_r(rd, DATA_MEM, '0);
    if (!early_data) begin
      at(90);
      rd2 = ar(LINE_A);
      at(100);
      model.on_axi_r(rd2, DATA_MEM, '0);
    end
    at(102);
    data_out(2, 6, 10, GS_E, 0, DATA_MEM);
    at(110);
    rsp_in(2, RSP_COMP_ACK, 10);
  endfunction

  // MD: with INJECT.META armed, a miss that decides from memory metadata finds its holders
  // unknown; a read granted from memory without the broadcast is refused
  function automatic void md_meta_injected(bit broadcast_sent, bit bad_line = 0);
    wf_ref_read rd;
    wf_ref_read rd2;
    start(1'b0);
    if (bad_line) model.meta_bad_lines[LINE_A] = 1'b1;
    else model.meta_armed = 1'b1;
    at(0);
    req(1, REQ_READ_SHARED, LINE_A, 5);
    at(3);
    rd = ar(LINE_A);
    if (!broadcast_sent) begin
      at(20);
      model.on_axi_r(rd, DATA_MEM, '0);
      at(22);
      commit_miss(9, REQ_READ_SHARED, 1, 5, LINE_A);
      at(24);
      data_out(1, 5, 9, GS_E, 0, DATA_MEM);
      at(30);
      rsp_in(1, RSP_COMP_ACK, 9);
      return;
    end
    at(20);
    model.on_axi_r(rd, DATA_MEM, '0);
    at(22);
    commit_unknown_holders(9, 1, 5);
    broadcast(9, 1, 5, 23, 50);
    at(70);
    rd2 = ar(LINE_A);
    at(80);
    model.on_axi_r(rd2, DATA_MEM, '0);
    at(82);
    data_out(1, 5, 9, GS_E, 0, DATA_MEM);
    at(90);
    rsp_in(1, RSP_COMP_ACK, 9);
  endfunction

  // Eviction of a dirty line: back-invalidation under a home txn no request committed, the
  // owner's data written, and a request to the line only once the eviction is over
  function automatic void evict_owner(bit early_commit);
    wf_ref_read rd;
    read_shared_miss(0, 0, 0);
    at(40);
    snp(1, SNP_INV_WB, LINE_A, 120, HOME_ID, 0);
    if (early_commit) begin
      at(41);
      req(2, REQ_READ_SHARED, LINE_A, 6);
      at(44);
      rd = ar(LINE_A);
      at(46);
      commit_miss(11, REQ_READ_SHARED, 2, 6, LINE_A);
    end
    at(50);
    data_in(1, DAT_SNP_RESP_DATA, 120, DATA_DIRTY);
    at(60);
    mem_write(LINE_A, DATA_DIRTY);
    at(70);
    model.on_axi_b(LINE_A);
    if (early_commit) begin
      model.on_axi_r(rd, DATA_MEM, '0);
      at(72);
      data_out(2, 6, 11, GS_E, 0, DATA_MEM);
      at(80);
      rsp_in(2, RSP_COMP_ACK, 11);
    end
  endfunction

  // INJECT.WQ_BE hit the line's write-queue entry, so its next memory write carries WUSER on
  // both beats
  function automatic void wq_be_poisoned_write(logic [1:0] wuser);
    build_shared(1, 0);
    model.wq_be_lines[LINE_A] = 1'b1;
    at(70);
    mem_write(LINE_A, DATA_DIRTY, wuser);
    at(90);
    model.on_axi_b(LINE_A);
  endfunction

  // MD: a line that has not committed since reset misses, even on the provisional way its own
  // lookup installed, and hits once a commit has installed it
  function automatic void md_first_commit_hit(bit first_hit);
    wf_ref_read rd;
    dir_result_t r;
    start(1'b0);
    at(0);
    req(1, REQ_READ_SHARED, LINE_A, 5);
    at(3);
    rd = ar(LINE_A);
    at(20);
    model.on_axi_r(rd, DATA_MEM, '0);
    at(22);
    r = result(9, REQ_READ_SHARED, 1, 5, LINE_A, DIR_I, '0, DIR_E, agent_bit(1), .mem_data(1),
               .grant(GS_E), .data_rsp(1), .compack(1));
    r.hit = first_hit;
    model.on_commit(r);
    at(24);
    data_out(1, 5, 9, GS_E, 0, DATA_MEM);
    at(30);
    rsp_in(1, RSP_COMP_ACK, 9);

    rd = read_forwarded(0);
    at(50);
    rsp_in(1, RSP_SNP_RESP, 10);
    at(52);
    rsp_in(2, RSP_COMP_ACK, 10);
    at(60);
    model.on_axi_r(rd, DATA_MEM, '0);
  endfunction

  initial begin
    scenarios = 0;
    scenario_failures = 0;

    read_shared_miss(0, 0, 0);
    expect_errors("ReadShared miss", 0);
    read_shared_miss(1, 0, 0);
    expect_errors("ReadShared miss, wrong next state", 1, "next_state");
    read_shared_miss(0, 1, 0);
    expect_errors("ReadShared miss, data not from memory", 1, "matches no memory read");
    read_shared_miss(0, 0, 1);
    expect_errors("ReadShared miss, CompAck missing", 1, "owes COMP_ACK");
    read_shared_miss(0, 0, 0, 0, 9);
    expect_errors("ReadShared miss, COMP_DATA with its home txn", 0);
    read_shared_miss(0, 0, 0, 0, 8);
    expect_errors("ReadShared miss, COMP_DATA with another home txn", 1, "carries home txn 8");
    read_shared_miss(0, 0, 0, 1);
    expect_errors("ReadShared miss, CompAck naming the agent's txn", 2,
                  "COMP_ACK from agent 1 txn 5");

    build_shared(0, 0);
    expect_errors("FwdShared to a clean owner", 0);
    build_shared(0, 1);
    expect_errors("FwdShared, owner response missing", 1, "response from 1");

    read_unique_shared(2, 0, 0, 0);
    expect_errors("ReadUnique from S, two invalidations", 0);
    read_unique_shared(1, 0, 0, 0);
    expect_errors("ReadUnique from S, ack count one short", 1, "ack 1, expected GS_E ack 2");
    read_unique_shared(2, 1, 0, 0);
    expect_errors("ReadUnique from S, one invalidation missing", 1, "SNP_INV to 2");
    read_unique_shared(2, 0, 1, 0);
    expect_errors("ReadUnique from S, invalidation to a non-sharer", 1, "does not list");
    read_unique_shared(2, 0, 0, 1);
    expect_errors("ReadUnique from S, data sent twice", 1, "not owed data");

    fwd_shared_dirty(0, 0);
    expect_errors("FwdShared to a dirty owner, written back", 0);
    fwd_shared_dirty(1, 0);
    expect_errors("FwdShared to a dirty owner, wrong data written", 1, "memory write of line");
    fwd_shared_dirty(0, 1);
    expect_errors("FwdShared to a dirty owner, never written", 1, "never reached memory");
    fwd_shared_dirty(0, 0, 2'b10, 2'b10);
    expect_errors("FwdShared to a dirty owner answering beat 1 poisoned, written poisoned", 0);
    fwd_shared_dirty(0, 0, 2'b10, 2'b00);
    expect_errors("FwdShared to a dirty owner answering beat 1 poisoned, written clean", 1,
                  "WUSER poison 00 on its beats, expected 10");
    fwd_shared_dirty(0, 0, 2'b00, 2'b01);
    expect_errors("FwdShared to a clean-data owner, written poisoned", 1,
                  "WUSER poison 01 on its beats, expected 00");

    commit_while_busy();
    expect_errors("commit while the line is busy", 1, "still owes COMP_ACK");

    victim_crossing_forward(0);
    expect_errors("Victim crossing a forward", 0);
    victim_crossing_forward(1);
    expect_errors("Victim crossing a forward, stale data pulled", 2, "pull=1(expected 0)");

    upgrade_loses(0);
    expect_errors("Upgrade losing to an invalidation", 0);
    upgrade_loses(1);
    expect_errors("Upgrade losing, wrongly acknowledged", 4, "next_vec=2(expected 4)");

    double_speculative_read();
    expect_errors("speculative read issued twice", 1, "belongs to no request");

    retry_then_grant(0);
    expect_errors("retry, grant and reissue with poison", 0);
    retry_then_grant(1);
    expect_errors("retry of a granted request", 2, "used a granted credit");

    class_order(1);
    expect_errors("granted resend committed ahead of an earlier request of its class", 0);
    class_order(1, 1);
    expect_errors("request committed ahead of an earlier granted resend of its class", 0);
    class_order(0);
    expect_errors("request committed ahead of an earlier request of its class", 1,
                  "a later request of its class");

    wrong_slice(0);
    expect_errors("wrong slice", 0);
    wrong_slice(1);
    expect_errors("wrong slice, committed anyway", 1, "no request waiting");

    atomic_add(0);
    expect_errors("atomic add to an invalid line", 0);
    atomic_add(1);
    expect_errors("atomic add, wrong sum written", 1, "memory write of line");
    atomic_add(0, 2'b01, 2'b01);
    expect_errors("atomic add over a read with beat 0 bad, written with beat 0 poisoned", 0);
    atomic_add(0, 2'b01, 2'b10);
    expect_errors("atomic add over a read with beat 0 bad, poison moved to beat 1", 1,
                  "WUSER poison 10 on its beats, expected 01");

    atomic_after_atomic(0);
    expect_errors("atomic after an atomic of its line, old line from its own read", 0);
    atomic_after_atomic(1);
    expect_errors("atomic after an atomic, sum over a read from before the first sum", 1,
                  "memory write of line");

    io_writes_in_order(0);
    expect_errors("I/O writes completed in sequence order", 0);
    io_writes_in_order(1);
    expect_errors("I/O writes completed out of sequence order", 2, "expected sequence 0 first");

    io_opcode_from_cache_agent(0);
    expect_errors("I/O opcode from a caching agent refused", 0);
    io_opcode_from_cache_agent(1);
    expect_errors("I/O opcode from a caching agent served", 4, "no request waiting");

    holders_unknown(1, 0);
    expect_errors("double-bit error, broadcast then memory", 0);
    holders_unknown(0, 0);
    expect_errors("holders unknown without an injected error", 1, "no directory error injected");
    holders_unknown(1, 1);
    expect_errors("double-bit error, data read before the last answer", 1,
                  "matches no memory read");

    md_meta_injected(1);
    expect_errors("MD: injected metadata error, broadcast then memory", 0);
    md_meta_injected(0);
    expect_errors("MD: injected metadata error, granted from the metadata", 4, "holders_unknown");

    evict_owner(0);
    expect_errors("eviction of a dirty line", 0);
    evict_owner(1);
    expect_errors("request served while its line is being evicted", 2,
                  "still owes response from 1");

    atomic_on_owned(0);
    expect_errors("atomic swap on a line owned clean elsewhere", 0);
    atomic_on_owned(1);
    expect_errors("atomic swap using data read before the owner answered", 2,
                  "no dirty data owed to it");

    txn_reuse(0);
    expect_errors("txn id reused before the CompAck of its previous request", 0);
    txn_reuse(1);
    expect_errors("txn id reused before its previous request has its data", 7, "reuses txn 5");

    upgrade_from_owner();
    expect_errors("Upgrade from the recorded owner", 0);

    wq_be_poisoned_write(2'b11);
    expect_errors("write-queue enable error, written with both beats poisoned", 0);
    wq_be_poisoned_write(2'b00);
    expect_errors("write-queue enable error, written clean", 1,
                  "WUSER poison 00 on its beats, expected 11");

    md_meta_injected(1, 1);
    expect_errors("MD: metadata left bad in memory, broadcast then memory", 0);
    md_meta_injected(0, 1);
    expect_errors("MD: metadata left bad in memory, granted from the metadata", 4,
                  "holders_unknown");
    md_first_commit_hit(0);
    expect_errors("MD: first commit of a line misses, the next one hits", 0);
    md_first_commit_hit(1);
    expect_errors("MD: first commit of a line reported as a hit", 1, "no lookup of line");

    if (scenario_failures == 0)
      $display("RESULT ref_model_selftest PASS (%0d scenarios)", scenarios);
    else
      $display("RESULT ref_model_selftest FAIL %0d of %0d scenarios", scenario_failures, scenarios);
    $finish;
  end

endmodule
