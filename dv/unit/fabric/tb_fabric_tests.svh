// Tests of tb_wf_fabric, included into the testbench module

// Outbound fabric credits for the next reset
task automatic set_out(int ch, int unsigned pool, int unsigned delay_max);
  out_pool[ch] = pool;
  out_delay_max[ch] = delay_max;
  out_hold[ch] = 1'b0;
endtask

task automatic set_out_defaults();
  set_out(CH_SNP, 8, 0);
  set_out(CH_RSP, 8, 0);
  set_out(CH_DAT, 16, 0);
endtask

// Results on consecutive cycles
task automatic drive_res_seq(dir_result_t res[$]);
  foreach (res[i]) begin
    @(negedge clk);
    dir_res_valid = 1'b1;
    dir_res = res[i];
  end
  @(negedge clk);
  dir_res_valid = 1'b0;
endtask

// A Victim or coherent head waits out its hold before its RetryAck, so each of them may take
// RETRY_HOLD cycles more
task automatic wait_retry_count(int target);
  int guard;
  guard = 0;
  while (retry_log.size() < target && guard < 500 + target * (RETRY_HOLD + 2)) begin
    @(negedge clk);
    guard++;
  end
  check(retry_log.size() >= target, $sformatf(
        "retry path: %0d of %0d messages", retry_log.size(), target));
endtask

task automatic wait_trk_count(int target);
  int guard;
  guard = 0;
  while (trk_req_log.size() < target && guard < 2000) begin
    @(negedge clk);
    guard++;
  end
  check(trk_req_log.size() >= target, $sformatf(
        "tracker got %0d of %0d requests", trk_req_log.size(), target));
endtask

function automatic int count_retry(retry_opcode_e opcode);
  int n;
  n = 0;
  foreach (retry_log[i]) if (retry_log[i].msg.opcode == opcode) n++;
  return n;
endfunction

function automatic int find_trk_req(agent_id_t src, agent_txn_t txn);
  foreach (trk_req_log[i]) begin
    if (trk_req_log[i].req.msg.src == src && trk_req_log[i].req.msg.txn == txn) return i;
  end
  return -1;
endfunction

function automatic bit was_retried(agent_id_t src, agent_txn_t txn);
  foreach (retry_log[i]) begin
    if (retry_log[i].msg.opcode == RTY_RETRY_ACK && retry_log[i].msg.tgt == src &&
        retry_log[i].msg.txn == txn) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

//------------------------------------------------------------------------------------------------
task automatic test_credits_after_init();
  begin_test("credits_after_init");
  set_out_defaults();
  reset_dut(1'b0, 1'b0);
  wait_cycles(30);
  for (int c = 0; c < NUM_CLS; c++) begin
    check(req_crd_total[c] == 0, $sformatf("class %0d got request credits before init", c));
  end
  check(rsp_crd_total == RSP_IN_DEPTH, $sformatf("RSP credits %0d", rsp_crd_total));
  check(dat_crd_total == DAT_IN_DEPTH, $sformatf("DAT credits %0d", dat_crd_total));

  // Init done but slice not enabled
  dir_ing_init_done = 1'b1;
  wait_cycles(20);
  for (int c = 0; c < NUM_CLS; c++) begin
    check(req_crd_total[c] == 0, $sformatf("class %0d got request credits while disabled", c));
  end

  cfg_ing_enable = 1'b1;
  wait_cycles(3);
  for (int c = 0; c < NUM_CLS; c++) begin
    check(req_crd_total[c] > 0 && req_crd_total[c] <= 2, $sformatf(
          "class %0d credits start (%0d)", c, req_crd_total[c]));
  end
  wait_cycles(30);
  for (int c = 0; c < NUM_CLS; c++) begin
    check(req_crd_total[c] == REQ_Q_DEPTH, $sformatf(
          "class %0d got %0d credits", c, req_crd_total[c]));
  end
  check(rsp_crd_total == RSP_IN_DEPTH && dat_crd_total == DAT_IN_DEPTH, "inbound credits changed");
  end_test();
endtask

//------------------------------------------------------------------------------------------------
typedef struct {
  agent_id_t   src;
  req_opcode_e opcode;
} stim_t;

task automatic test_accept_timing();
  stim_t stim[$];
  int n;
  int sent_per_cls[NUM_CLS];

  begin_test("accept_timing");
  set_out_defaults();
  reset_dut(1'b1, 1'b1);
  room = '1;
  wait_req_credits();

  stim = '{
      '{5'd3, REQ_READ_SHARED},
      '{5'd5, REQ_VICTIM_DIRTY},
      '{5'd17, REQ_IO_WRITE},
      '{5'd16, REQ_IO_READ},
      '{5'd9, REQ_ATOMIC},
      '{5'd2, REQ_UPGRADE},
      '{5'd16, REQ_IO_WRITE_PARTIAL},
      '{5'd4, REQ_READ_UNIQUE},
      '{5'd11, REQ_VICTIM_CLEAN},
      '{5'd0, REQ_READ_SHARED},
      '{5'd1, REQ_READ_SHARED},
      '{5'd7, REQ_VICTIM_CLEAN}
  };
  n = stim.size();
  foreach (sent_per_cls[c]) sent_per_cls[c] = 0;

  // Spaced out, then back to back
  for (int i = 0; i < 6; i++) begin
    req_tx_q.push_back(mk_req(stim[i].src, stim[i].opcode, 8'(i), line_addr_of(i, SLICE), 1'b0));
    sent_per_cls[ref_class(stim[i].opcode)]++;
    wait_cycles(4);
  end
  for (int i = 6; i < n; i++) begin
    req_tx_q.push_back(mk_req(stim[i].src, stim[i].opcode, 8'(i), line_addr_of(i, SLICE), 1'b0));
    sent_per_cls[ref_class(stim[i].opcode)]++;
  end
  wait_trk_count(n);
  wait_cycles(10);

  check(trk_req_log.size() == n, $sformatf("%0d requests at the tracker", trk_req_log.size()));
  check(port_req_log.size() == n, "port log");
  for (int i = 0; i < n && i < trk_req_log.size(); i++) begin
    check(trk_req_log[i].cyc == port_req_log[i].cyc + 1, $sformatf(
          "request %0d at the tracker in cycle %0d, at the port in %0d",
          i,
          trk_req_log[i].cyc,
          port_req_log[i].cyc
          ));
    check(trk_req_log[i].req.msg == port_req_log[i].msg, $sformatf("request %0d payload", i));
    check(trk_req_log[i].req.cls == ref_class(port_req_log[i].msg.opcode), $sformatf(
          "request %0d class", i));
    check(trk_req_log[i].req.rpool == ref_rpool(port_req_log[i].msg.opcode, port_req_log[i].msg.src
          ), $sformatf("request %0d pool", i));
  end
  check(perf_count[PERF_REQ_ACCEPT] == n, "accept count");
  check(retry_log.size() == 0, "unexpected retry path traffic");
  for (int c = 0; c < NUM_CLS; c++) begin
    check(req_crd_total[c] == REQ_Q_DEPTH + sent_per_cls[c], $sformatf(
          "class %0d credit returns %0d", c, req_crd_total[c]));
  end
  check(ing_err_log.size() == 0, "unexpected error event");
  end_test();
endtask

//------------------------------------------------------------------------------------------------
// Eight COH requests from six agents are retried while there is no room, agent 7 joins, then the
// room signal toggles and the grants must follow round-robin order over agents, one grant per
// retried request.
task automatic test_retry_grant();
  agent_id_t agents[$];
  agent_id_t grant_order[$];
  agent_id_t expect_order[$];
  int room_low_accepts;
  int guard;

  begin_test("retry_grant");
  set_out_defaults();
  reset_dut(1'b1, 1'b1);
  room = '0;
  retry_ready_random = 1'b1;
  wait_req_credits();

  agents = '{5'd0, 5'd1, 5'd2, 5'd2, 5'd2, 5'd3, 5'd4, 5'd5};
  foreach (agents[i]) begin
    req_tx_q.push_back(
        mk_req(agents[i], REQ_READ_UNIQUE, 8'h10 + 8'(i), line_addr_of(100 + i, SLICE), 1'b0));
  end
  wait_retry_count(8);
  req_tx_q.push_back(mk_req(5'd7, REQ_READ_SHARED, 8'h20, line_addr_of(200, SLICE), 1'b0));
  wait_retry_count(9);
  wait_cycles(5);

  check(trk_req_log.size() == 0, "request admitted without room");
  check(count_retry(RTY_CREDIT_GRANT) == 0, "grant without room");
  foreach (retry_log[i]) begin
    check(retry_log[i].msg.opcode == RTY_RETRY_ACK && retry_log[i].msg.cls == CLS_COH, $sformatf(
          "retry message %0d", i));
  end
  check(retries_of[2][CLS_COH] == 3, "agent 2 retries");

  // Grants under a toggling room signal
  auto_grant = 1'b1;
  grant_delay_max = 8;
  guard = 0;
  while (count_retry(
      RTY_CREDIT_GRANT
  ) < 9 && guard < 400) begin
    room = $urandom_range(0, 1) ? 5'b00010 : 5'b00000;
    wait_cycles(1);
    guard++;
  end
  room = '0;
  wait_trk_count(9);
  wait_cycles(20);

  expect_order = '{5'd0, 5'd1, 5'd2, 5'd3, 5'd4, 5'd5, 5'd7, 5'd2, 5'd2};
  foreach (retry_log[i]) begin
    if (retry_log[i].msg.opcode == RTY_CREDIT_GRANT) grant_order.push_back(retry_log[i].msg.tgt);
  end
  check(grant_order == expect_order, $sformatf("grant order %p", grant_order));
  check(grant_log.size() == 9, $sformatf("%0d tracker grant pulses", grant_log.size()));
  foreach (grant_log[i]) begin
    check(grant_log[i].rpool == RPOOL_COH && grant_log[i].room[RPOOL_COH], $sformatf(
          "grant pulse %0d", i));
  end
  foreach (retry_log[i]) begin
    if (retry_log[i].msg.opcode == RTY_CREDIT_GRANT) begin
      check(retry_log[i].msg.cls == CLS_COH && retry_log[i].msg.txn == '0, "grant fields");
    end
  end

  // Every granted request is accepted, with or without room
  check(trk_req_log.size() == 9, $sformatf("%0d requests at the tracker", trk_req_log.size()));
  room_low_accepts = 0;
  foreach (trk_req_log[i]) begin
    check(trk_req_log[i].req.msg.granted, "ungranted request admitted");
    if (!trk_req_log[i].room[RPOOL_COH]) room_low_accepts++;
  end
  check(room_low_accepts > 0, "no granted request arrived while the room signal was low");
  check(count_retry(RTY_RETRY_ACK) == 9, "granted request retried");
  for (int i = 0; i < 8; i++) begin
    check(find_trk_req(agents[i], 8'h10 + 8'(i)) >= 0, $sformatf("request %0d never accepted", i));
  end
  check(find_trk_req(5'd7, 8'h20) >= 0, "agent 7 never accepted");
  check(
      perf_count[PERF_REQ_RETRY] == 9 && perf_count[PERF_CREDIT_GRANT] == 9 &&
        perf_count[PERF_REQ_ACCEPT] == 9,
      "event counts");
  end_test();
endtask

//------------------------------------------------------------------------------------------------
// Sixteen requests wait while new ungranted requests keep arriving with room for grants but no
// entry beyond those owed. Newcomers must be retried, grants must keep flowing, and in the end
// every request is accepted once and every agent got one grant per retry.
task automatic test_retry_grant_join();
  int total;
  int guard;

  begin_test("retry_grant_join");
  set_out_defaults();
  reset_dut(1'b1, 1'b1);
  room = '0;
  wait_req_credits();

  for (int round = 0; round < 2; round++) begin
    for (int i = 0; i < 8; i++) begin
      req_tx_q.push_back(mk_req(
                         5'(i % 4),
                         REQ_READ_UNIQUE,
                         8'(round * 8 + i),
                         line_addr_of(
                             300 + round * 8 + i, SLICE
                         ),
                         1'b0
                         ));
    end
    wait_retry_count((round + 1) * 8);
  end
  check(trk_req_log.size() == 0, "request admitted without room");

  auto_grant = 1'b1;
  grant_delay_max = 3;
  admit = '0;
  room = 5'b00010;
  for (int i = 0; i < 12; i++) begin
    req_tx_q.push_back(
        mk_req(5'(8 + i % 3), REQ_READ_SHARED, 8'h40 + 8'(i), line_addr_of(400 + i, SLICE), 1'b0));
  end
  total = 16 + 12;
  guard = 0;
  while (trk_req_log.size() < total && guard < 2000) begin
    wait_cycles(1);
    guard++;
  end
  wait_cycles(10);

  check(trk_req_log.size() == total, $sformatf("%0d of %0d accepted", trk_req_log.size(), total));
  for (int i = 0; i < 16; i++) begin
    check(find_trk_req(5'(i % 4), 8'(i)) >= 0, $sformatf("waiting request %0d lost", i));
  end
  for (int i = 0; i < 3; i++) begin
    check(was_retried(5'(8 + i), 8'h40 + 8'(i)), $sformatf(
          "newcomer %0d admitted past waiting agents", 8 + i));
  end
  for (int i = 0; i < 12; i++) begin
    check(find_trk_req(5'(8 + i % 3), 8'h40 + 8'(i)) >= 0, $sformatf("newcomer %0d lost", i));
  end
  for (int a = 0; a < 32; a++) begin
    check(grants_of[a][CLS_COH] == retries_of[a][CLS_COH], $sformatf(
          "agent %0d: %0d retries, %0d grants", a, retries_of[a][CLS_COH], grants_of[a][CLS_COH]));
  end
  foreach (trk_req_log[i]) begin
    check(trk_req_log[i].req.msg.granted == was_retried(
          trk_req_log[i].req.msg.src, trk_req_log[i].req.msg.txn), $sformatf(
          "request %0d granted flag against its retry", i));
  end
  check(count_retry(RTY_RETRY_ACK) == count_retry(RTY_CREDIT_GRANT), "retries and grants differ");
  end_test();
endtask

//------------------------------------------------------------------------------------------------
// Agent 16's writes and its reads are retry pools of their own. Room for its writes gives a grant
// of class IO write only, and its read waits for room in the IO read pool.
task automatic test_io_victim_pools();
  int i16w;
  int i16r;
  int i17;
  int ivic;

  begin_test("io_victim_pools");
  set_out_defaults();
  reset_dut(1'b1, 1'b1);
  room = 5'b01011;
  wait_req_credits();
  auto_grant = 1'b1;
  grant_delay_max = 2;

  req_tx_q.push_back(mk_req(5'd16, REQ_IO_READ, 8'h01, line_addr_of(500, SLICE), 1'b0));
  req_tx_q.push_back(mk_req(5'd17, REQ_IO_WRITE, 8'h02, line_addr_of(501, SLICE), 1'b0));
  req_tx_q.push_back(mk_req(5'd3, REQ_VICTIM_CLEAN, 8'h03, line_addr_of(502, SLICE), 1'b0));
  req_tx_q.push_back(mk_req(5'd16, REQ_IO_WRITE, 8'h05, line_addr_of(505, SLICE), 1'b0));
  wait_retry_count(2);
  wait_cycles(10);
  check(count_retry(RTY_RETRY_ACK) == 2, "agent 16 read and write not both retried");
  check(retry_log[0].msg.tgt == 5'd16 && retry_log[0].msg.txn == 8'h01 &&
        retry_log[0].msg.cls == CLS_IO_READ, "the read's RetryAck");
  check(retry_log[1].msg.tgt == 5'd16 && retry_log[1].msg.txn == 8'h05 &&
        retry_log[1].msg.cls == CLS_IO, "the write's RetryAck");
  i17  = find_trk_req(5'd17, 8'h02);
  ivic = find_trk_req(5'd3, 8'h03);
  check(i17 >= 0 && trk_req_log[i17].req.rpool == RPOOL_IO1 && trk_req_log[i17].req.cls == CLS_IO,
        "agent 17 write");
  check(ivic >= 0 && trk_req_log[ivic].req.rpool == RPOOL_VICTIM, "victim");

  // Room for agent 16's writes only: the write is granted, the read keeps waiting
  room = 5'b01111;
  wait_trk_count(3);
  wait_cycles(20);
  i16w = find_trk_req(5'd16, 8'h05);
  check(i16w >= 0 && trk_req_log[i16w].req.msg.granted && trk_req_log[i16w].req.rpool == RPOOL_IO0,
        "agent 16 granted write");
  check(find_trk_req(5'd16, 8'h01) < 0, "agent 16 read accepted without room for reads");
  check(count_retry(RTY_CREDIT_GRANT) == 1, "grants before room for reads");

  // A second read from 16 is retried while reads have no room
  req_tx_q.push_back(mk_req(5'd16, REQ_IO_READ, 8'h04, line_addr_of(503, SLICE), 1'b0));
  wait_retry_count(4);
  check(was_retried(5'd16, 8'h04), "second read admitted past the waiting one");

  // Room for reads: both reads are granted in class IO read and accepted
  room = 5'b11111;
  wait_trk_count(5);
  wait_cycles(20);
  i16r = find_trk_req(5'd16, 8'h01);
  check(i16r >= 0 && trk_req_log[i16r].req.msg.granted &&
        trk_req_log[i16r].req.rpool == RPOOL_IO_READ && trk_req_log[i16r].req.cls == CLS_IO,
        "agent 16 granted read");
  check(find_trk_req(5'd16, 8'h04) >= 0, "second read from 16 lost");
  foreach (retry_log[i]) begin
    if (retry_log[i].msg.opcode == RTY_CREDIT_GRANT) begin
      check(retry_log[i].msg.tgt == 5'd16, "grant target");
    end
  end
  check(grant_log.size() == 3 && grant_log[0].rpool == RPOOL_IO0 &&
        grant_log[1].rpool == RPOOL_IO_READ && grant_log[2].rpool == RPOOL_IO_READ,
        "grant pools");
  check(grants_of[16][CLS_IO] == 1 && grants_of[16][CLS_IO_READ] == 2, "grants per class");
  check(count_retry(RTY_RETRY_ACK) == count_retry(RTY_CREDIT_GRANT), "retries and grants differ");
  end_test();
endtask

//------------------------------------------------------------------------------------------------
task automatic test_request_errors();
  req_msg_t bad[$];
  req_msg_t good;
  int sent_per_cls[NUM_CLS];

  begin_test("request_errors");
  set_out_defaults();
  reset_dut(1'b1, 1'b1);
  room = '1;
  wait_req_credits();

  bad.push_back(mk_req(5'd3, REQ_READ_SHARED, 8'h31, line_addr_of(600, 4'd6), 1'b0));
  bad.push_back(mk_req(5'd3, REQ_IO_READ, 8'h32, line_addr_of(601, SLICE), 1'b0));
  bad.push_back(mk_req(5'd16, REQ_READ_SHARED, 8'h33, line_addr_of(602, SLICE), 1'b0));
  bad.push_back(mk_req(5'd17, REQ_VICTIM_CLEAN, 8'h34, line_addr_of(603, SLICE), 1'b0));
  bad.push_back(mk_req(5'd4, REQ_READ_SHARED, 8'h35, line_addr_of(604, SLICE), 1'b1));
  bad.push_back(mk_req(5'd2, req_opcode_e'(4'd12), 8'h36, line_addr_of(605, SLICE), 1'b0));
  bad.push_back(mk_req(5'd17, REQ_ATOMIC, 8'h37, line_addr_of(606, SLICE), 1'b0));
  bad.push_back(mk_req(5'd20, REQ_READ_SHARED, 8'h38, line_addr_of(607, SLICE), 1'b0));
  good = mk_req(5'd5, REQ_READ_SHARED, 8'h39, line_addr_of(608, SLICE), 1'b0);
  foreach (sent_per_cls[c]) sent_per_cls[c] = 0;
  foreach (bad[i]) begin
    req_tx_q.push_back(bad[i]);
    sent_per_cls[ref_class(bad[i].opcode)]++;
  end
  req_tx_q.push_back(good);
  sent_per_cls[CLS_COH]++;
  wait_cycles(60);

  check(trk_req_log.size() == 1 && trk_req_log[0].req.msg == good,
        "only the good request reaches the tracker");
  check(out_rsp_log.size() == bad.size(), $sformatf("%0d error responses", out_rsp_log.size()));
  foreach (bad[i]) begin
    bit found;
    found = 1'b0;
    foreach (out_rsp_log[j]) begin
      if (out_rsp_log[j].msg.tgt == bad[i].src && out_rsp_log[j].msg.txn == bad[i].txn &&
          out_rsp_log[j].msg.opcode == RSP_ERR && out_rsp_log[j].msg.src == HOME_ID) begin
        found = 1'b1;
      end
    end
    check(found, $sformatf("no RSP_ERR for bad request %0d", i));
  end
  check(count_err(ing_err_log, ERR_SLICE) == 1, "wrong-slice error count");
  check(count_err(ing_err_log, ERR_PROTO) == bad.size() - 1, "protocol error count");
  foreach (ing_err_log[i]) begin
    if (ing_err_log[i].err.hit[ERR_SLICE]) begin
      check(ing_err_log[i].err.agent == 5'd3 && ing_err_log[i].err.line_addr == bad[0].addr[47:6],
            "wrong-slice error fields");
    end
  end
  for (int c = 0; c < NUM_CLS; c++) begin
    check(req_crd_total[c] == REQ_Q_DEPTH + sent_per_cls[c], $sformatf("class %0d credit returns", c
          ));
  end
  check(retry_log.size() == 0, "retry traffic for errored requests");
  check(cancel_log.size() == 0, "a request without a grant cancelled one");
  end_test();
endtask

//------------------------------------------------------------------------------------------------
// A malformed request, an unexpected response and an unexpected data beat reach the ingress
// in the same cycle. Each is a protocol error of its own and none may hide another.
task automatic test_request_errors_same_cycle();
  req_msg_t req;
  rsp_msg_t rsp;
  dat_msg_t dat;
  int same_cycle;

  begin_test("request_errors_same_cycle");
  set_out_defaults();
  reset_dut(1'b1, 1'b1);
  room = '1;
  wait_req_credits();

  req = mk_req(5'd2, req_opcode_e'(4'd13), 8'h51, line_addr_of(700, SLICE), 1'b0);
  rsp = '0;
  rsp.src = 5'd7;
  rsp.tgt = HOME_ID;
  rsp.opcode = RSP_INV_ACK;
  rsp.txn = 8'd4;
  dat = '0;
  dat.src = 5'd9;
  dat.tgt = HOME_ID;
  dat.opcode = DAT_COMP_DATA;
  dat.txn = 8'd5;
  dat.be = '1;
  for (int round = 0; round < 4; round++) begin
    @(negedge clk);
    req.txn = 8'h51 + 8'(round);
    req_tx_q.push_back(req);
    rsp_tx_q.push_back(rsp);
    dat_tx_q.push_back(dat);
  end
  wait_cycles(30);

  check(count_err(ing_err_log, ERR_PROTO) == 12, $sformatf(
        "%0d protocol error events for 12 errors", count_err(ing_err_log, ERR_PROTO)));
  same_cycle = 0;
  foreach (ing_err_log[i]) begin
    if (ing_err_log[i].source == 0) begin
      check(ing_err_log[i].err.agent == 5'd2 && ing_err_log[i].err.line_addr == req.addr[47:6],
            "request error fields");
    end else begin
      check(ing_err_log[i].err.agent == ((ing_err_log[i].source == 1) ? 5'd7 : 5'd9), $sformatf(
            "sink error %0d agent %0d", i, ing_err_log[i].err.agent));
      check(ing_err_log[i].err.line_addr == entry_line((ing_err_log[i].source == 1) ? 7'd4 : 7'd5),
            $sformatf("sink error %0d line %h", i, ing_err_log[i].err.line_addr));
    end
    if (i > 0 && ing_err_log[i].cyc == ing_err_log[i-1].cyc) same_cycle++;
  end
  check(same_cycle > 0, "no two errors met in one cycle");
  check(out_rsp_log.size() == 4, "error responses to the requests");
  end_test();
endtask

//------------------------------------------------------------------------------------------------
// The tracker's pool accounting drives the room signal. The shared entries are filled, agents are
// retried, and every granted resend is for another slice or malformed. A refused granted request
// must give its reserved entry back, so a single freed entry carries every waiting agent through
// its grant, in the COH pool (shared claims) and in the Victim pool (reserved claims).
task automatic test_grant_cancel();
  int filled;
  int guard;
  int waiting;
  int errors_before;
  req_msg_t good;

  begin_test("grant_cancel");
  set_out_defaults();
  reset_dut(1'b1, 1'b1);
  use_pool = 1'b1;
  wait_req_credits();

  // Fill the shared entries one request at a time until the COH pool has no room, so that no
  // request is retried here
  filled = 0;
  while (pool_room[RPOOL_COH] && filled < 200) begin
    req_tx_q.push_back(
        mk_req(
        5'(filled % 16), REQ_READ_SHARED, 8'(filled), line_addr_of(1000 + filled, SLICE), 1'b0));
    filled++;
    wait_trk_count(filled);
    wait_cycles(2);
  end
  wait_cycles(20);
  check(retry_log.size() == 0, "retried while filling");
  check(!pool_room[RPOOL_COH], "the COH pool never ran out of room");
  check(pool_used[POOL_SHARED] == TRK_CNT_W'(POOL_SHARED_SIZE), $sformatf(
        "%0d shared entries in use when the room went", pool_used[POOL_SHARED]));
  clear_logs();

  // Agents 0 to 11 are retried, and every grant they get is spoiled
  for (int a = 0; a < 12; a++) begin
    req_tx_q.push_back(mk_req(
                       5'(a), REQ_READ_UNIQUE, 8'h80 + 8'(a), line_addr_of(1200 + a, SLICE), 1'b0));
  end
  wait_retry_count(12);
  check(count_retry(RTY_CREDIT_GRANT) == 0, "grant without room");
  auto_grant = 1'b1;
  spoil_grants = 1'b1;
  grant_delay_max = 4;

  // One freed entry must serve all twelve
  pool_release(POOL_SHARED);
  guard = 0;
  while (count_retry(
      RTY_CREDIT_GRANT
  ) < 12 && guard < 1000) begin
    wait_cycles(1);
    guard++;
  end
  wait_cycles(40);
  check(count_retry(RTY_CREDIT_GRANT) == 12, $sformatf(
        "%0d grants for 12 retried requests from one freed entry", count_retry(RTY_CREDIT_GRANT)));
  check(cancel_log.size() == 12, $sformatf("%0d cancels", cancel_log.size()));
  foreach (cancel_log[i]) check(cancel_log[i].rpool == RPOOL_COH, "cancel pool");
  check(trk_req_log.size() == 0, "a spoiled request reached the tracker");
  check(out_rsp_log.size() == 12, $sformatf("%0d error responses", out_rsp_log.size()));
  check(count_err(ing_err_log, ERR_SLICE) == 6 && count_err(ing_err_log, ERR_PROTO) == 6,
        "errors logged for the spoiled requests");
  check(pool_grant_shr[RPOOL_COH] == '0 && pool_grant_rsv[RPOOL_COH] == '0,
        "claims left after the cancels");
  check(pool_room[RPOOL_COH], "the freed entry did not come back");

  // The entry is still there for an ordinary request
  spoil_grants = 1'b0;
  good = mk_req(5'd13, REQ_READ_SHARED, 8'hC0, line_addr_of(1300, SLICE), 1'b0);
  req_tx_q.push_back(good);
  wait_trk_count(1);
  check(trk_req_log.size() == 1 && trk_req_log[0].req.msg == good, "request after the cancels");

  // Victim pool: its reserved entries are taken, then waiting Victims are granted from the reserve
  clear_logs();
  for (int a = 0; a < RSV_VICTIM; a++) begin
    req_tx_q.push_back(
        mk_req(5'(a), REQ_VICTIM_DIRTY, 8'h90 + 8'(a), line_addr_of(1400 + a, SLICE), 1'b0));
  end
  wait_trk_count(RSV_VICTIM);
  check(!pool_room[RPOOL_VICTIM], "Victim pool still has room with its reserve taken");
  spoil_grants = 1'b1;
  for (int a = 4; a < 10; a++) begin
    req_tx_q.push_back(
        mk_req(5'(a), REQ_VICTIM_CLEAN, 8'hA0 + 8'(a), line_addr_of(1500 + a, SLICE), 1'b0));
  end
  wait_retry_count(6);
  pool_release(POOL_VICTIM);
  guard = 0;
  while (count_retry(
      RTY_CREDIT_GRANT
  ) < 6 && guard < 1000) begin
    wait_cycles(1);
    guard++;
  end
  wait_cycles(40);
  check(
      count_retry(RTY_CREDIT_GRANT) == 6, $sformatf(
      "%0d Victim grants for 6 retried Victims from one freed entry", count_retry(RTY_CREDIT_GRANT)
      ));
  check(cancel_log.size() == 6, $sformatf("%0d Victim cancels", cancel_log.size()));
  foreach (cancel_log[i]) check(cancel_log[i].rpool == RPOOL_VICTIM, "Victim cancel pool");
  check(pool_grant_rsv[RPOOL_VICTIM] == '0 && pool_grant_shr[RPOOL_VICTIM] == '0,
        "Victim claims left after the cancels");
  check(pool_room[RPOOL_VICTIM], "the freed Victim entry did not come back");
  for (int a = 0; a < 32; a++) begin
    for (int c = 0; c < NUM_CLS; c++) begin
      check(grants_of[a][c] == retries_of[a][c], $sformatf(
            "agent %0d class %0d: %0d retries, %0d grants", a, c, retries_of[a][c], grants_of[a][c]
            ));
    end
  end
  use_pool = 1'b0;
  end_test();
endtask

//------------------------------------------------------------------------------------------------
// Turns on the retry path and on new claims, replayed from cyc_log. The reference follows each
// retry pool's grants owed and unspent, the new requests and resends waiting at the home, and
// room and admit. It needs a retry path with room in every cycle (port always ready), new
// requests waiting in one class queue only, and resends that never find the granted queue full.
typedef struct {
  int acks;
  int acks_ready;
  int acks_over;
  int acks_short;
  int contests;
  int contest_grants;
  int contest_repeats;
  int contest_lost;
  int cap_over;
} turn_stats_t;

function automatic turn_stats_t turn_stats(int unsigned from_cyc);
  turn_stats_t st;
  int owed[NUM_RPOOLS];
  int unspent[NUM_RPOOLS];
  int new_waiting[NUM_RPOOLS];
  int resend_waiting;
  int passed;
  int last_winner;
  bit grant_ready;
  bit head_claims;
  bit head_acks;

  st = '{default: 0};
  owed = '{default: 0};
  unspent = '{default: 0};
  new_waiting = '{default: 0};
  resend_waiting = 0;
  passed = 0;
  last_winner = -1;
  foreach (cyc_log[i]) begin
    cyc_ev_t e;
    e = cyc_log[i];

    // What could happen in this cycle, from what came before it
    grant_ready = 1'b0;
    head_claims = 1'b0;
    head_acks = 1'b0;
    for (int p = 0; p < NUM_RPOOLS; p++) begin
      if (e.room[p] && owed[p] > 0 && unspent[p] < int'(GRANT_CAP)) grant_ready = 1'b1;
      if (new_waiting[p] > 0 && resend_waiting == 0 && e.admit[p]) head_claims = 1'b1;
      if (new_waiting[p] > 0 && !e.admit[p]) head_acks = 1'b1;
    end
    if (e.grant && unspent[e.grant_rpool] >= int'(GRANT_CAP)) st.cap_over++;

    if (e.cyc >= from_cyc) begin
      // A new claim and a grant both ready take turns
      if (head_claims && grant_ready) begin
        int winner;
        winner = e.grant ? 1 : (e.trk && !e.trk_granted) ? 0 : -1;
        st.contests++;
        if (winner < 0) st.contest_lost++;
        else if (winner == last_winner) st.contest_repeats++;
        if (winner == 1) st.contest_grants++;
        last_winner = winner;
      end

      // A RetryAck waits for at most RETRY_ACK_WAIT grants, and for exactly that many when a
      // grant is ready beside it
      if (e.retry) begin
        st.acks++;
        if (passed > int'(RETRY_ACK_WAIT)) st.acks_over++;
        if (grant_ready) begin
          st.acks_ready++;
          if (passed != int'(RETRY_ACK_WAIT)) st.acks_short++;
        end
      end
    end
    if (e.retry) passed = 0;
    else if (head_acks && e.grant) passed++;

    // Counts after the cycle
    if (e.arrive) begin
      if (e.arrive_granted) resend_waiting++;
      else new_waiting[e.arrive_rpool]++;
    end
    if (e.trk) begin
      if (e.trk_granted) begin
        resend_waiting--;
        unspent[e.trk_rpool]--;
      end else begin
        new_waiting[e.trk_rpool]--;
      end
    end
    if (e.cancel) begin
      resend_waiting--;
      unspent[e.cancel_rpool]--;
    end
    if (e.retry) begin
      new_waiting[e.retry_rpool]--;
      owed[e.retry_rpool]++;
    end
    if (e.grant) begin
      owed[e.grant_rpool]--;
      unspent[e.grant_rpool]++;
    end
  end
  return st;
endfunction

//------------------------------------------------------------------------------------------------
// I/O reads are retried at once, so with agents waiting for grants and new reads of the same pool
// arriving one per cycle, a RetryAck and a CreditGrant keep wanting the retry path together. The
// agents resend at once, ahead of their new requests, so grants are spent and keep flowing under
// the cap. Grants go first, a waiting RetryAck is passed by at most RETRY_ACK_WAIT of them, and by
// exactly that many when a grant could also go in its own cycle. In the end every request is
// accepted once, each retried one with its grant.
task automatic test_retry_turns();
  int unsigned stream_start;
  int guard;
  int total;
  turn_stats_t st;

  begin_test("retry_turns");
  set_out_defaults();
  reset_dut(1'b1, 1'b1);
  room = '0;
  wait_req_credits();

  for (int i = 0; i < 16; i++) begin
    req_tx_q.push_back(mk_req(5'(16 + i % 2), REQ_IO_READ, 8'h10 + 8'(i),
                              line_addr_of(1600 + i, SLICE), 1'b0));
  end
  wait_retry_count(16);
  check(count_retry(RTY_CREDIT_GRANT) == 0, "grant without room");

  // Room for grants comes back while a stream of new reads arrives, none of them admitted
  auto_grant = 1'b1;
  resend_first = 1'b1;
  grant_delay_max = 0;
  admit = '0;
  room = 5'b10000;
  stream_start = cyc;
  for (int i = 0; i < 40; i++) begin
    req_tx_q.push_back(mk_req(5'(16 + i % 2), REQ_IO_READ, 8'h40 + 8'(i),
                              line_addr_of(1700 + i, SLICE), 1'b0));
  end
  total = 16 + 40;
  guard = 0;
  while (trk_req_log.size() < total && guard < 4000) begin
    wait_cycles(1);
    guard++;
  end
  wait_cycles(10);
  room = '0;

  st = turn_stats(stream_start);
  check(st.acks == 40, $sformatf("%0d of 40 new reads retried", st.acks));
  check(st.acks_over == 0, $sformatf("%0d RetryAcks passed by more than %0d grants", st.acks_over,
                                     RETRY_ACK_WAIT));
  check(st.acks_short == 0, $sformatf(
        "%0d RetryAcks went beside a ready grant before %0d grants passed them", st.acks_short,
        RETRY_ACK_WAIT));
  check(st.acks_ready >= 8, $sformatf("only %0d RetryAcks met a ready grant", st.acks_ready));
  check(st.cap_over == 0, $sformatf("%0d grants at the cap", st.cap_over));
  check(trk_req_log.size() == total, $sformatf("%0d of %0d accepted", trk_req_log.size(), total));
  foreach (trk_req_log[i]) begin
    check(trk_req_log[i].req.msg.granted, $sformatf("request %0d admitted without admit", i));
  end
  for (int a = 16; a < 18; a++) begin
    check(grants_of[a][CLS_IO_READ] == retries_of[a][CLS_IO_READ], $sformatf(
          "agent %0d: %0d retries, %0d grants", a, retries_of[a][CLS_IO_READ],
          grants_of[a][CLS_IO_READ]));
  end
  $display("[%0d] retry_turns: %0d RetryAcks, %0d beside a ready grant", cyc, st.acks,
           st.acks_ready);
  end_test();
endtask

//------------------------------------------------------------------------------------------------
// Agents wait for grants in three retry pools (coherent, I/O read and agent 16's I/O writes)
// while Victims that have room arrive back to back. A Victim taken on room and a grant both claim
// an entry, so when both are ready they take turns. The agents hold their resends, so each pool
// stops at GRANT_CAP grants unspent, and all of those go out while the Victims are still being
// admitted.
task automatic test_admit_grant_turns();
  int admitted;
  int grants_in_stream;
  int unsigned stream_start;
  int unsigned stream_end;
  turn_stats_t st;

  begin_test("admit_grant_turns");
  set_out_defaults();
  reset_dut(1'b1, 1'b1);
  room = '0;
  wait_req_credits();

  for (int i = 0; i < 8; i++) begin
    req_tx_q.push_back(
        mk_req(5'(i), REQ_READ_UNIQUE, 8'h10 + 8'(i), line_addr_of(1800 + i, SLICE), 1'b0));
    req_tx_q.push_back(
        mk_req(5'(16 + i % 2), REQ_IO_READ, 8'h20 + 8'(i), line_addr_of(1810 + i, SLICE), 1'b0));
    req_tx_q.push_back(
        mk_req(5'd16, REQ_IO_WRITE, 8'h30 + 8'(i), line_addr_of(1820 + i, SLICE), 1'b0));
  end
  wait_retry_count(24);
  check(count_retry(RTY_RETRY_ACK) == 24 && trk_req_log.size() == 0,
        "waiting requests not retried");

  room  = '1;
  admit = pool_bit(RPOOL_VICTIM);
  stream_start = cyc;
  for (int i = 0; i < 40; i++) begin
    req_tx_q.push_back(mk_req(5'(8 + i % 8), REQ_VICTIM_DIRTY, 8'h40 + 8'(i),
                              line_addr_of(1900 + i, SLICE), 1'b0));
  end
  while (req_tx_q.size() != 0) wait_cycles(1);
  wait_cycles(4 * REQ_Q_DEPTH);
  room  = '0;
  admit = '1;

  admitted = 0;
  stream_end = 0;
  foreach (trk_req_log[i]) begin
    if (!trk_req_log[i].req.msg.granted) begin
      admitted++;
      stream_end = trk_req_log[i].cyc;
    end
  end
  check(admitted == 40, $sformatf("%0d of 40 Victims admitted", admitted));
  check(count_retry(RTY_RETRY_ACK) == 24, "a Victim with room was retried");
  check(grant_log.size() == 3 * GRANT_CAP, $sformatf(
        "%0d grants from three pools with nothing spent", grant_log.size()));
  grants_in_stream = 0;
  foreach (grant_log[i]) if (grant_log[i].cyc < stream_end) grants_in_stream++;
  check(grants_in_stream == grant_log.size(), $sformatf(
        "only %0d of %0d grants made while 40 Victims were admitted", grants_in_stream,
        grant_log.size()));

  st = turn_stats(stream_start);
  check(st.contests >= 2 * GRANT_CAP, $sformatf(
        "only %0d cycles with a Victim and a grant both ready", st.contests));
  check(st.contest_lost == 0, $sformatf("%0d such cycles made no claim", st.contest_lost));
  check(st.contest_repeats == 0, $sformatf("%0d turns taken twice in a row", st.contest_repeats));
  check(st.cap_over == 0, $sformatf("%0d grants at the cap", st.cap_over));
  $display("[%0d] admit_grant_turns: %0d contested cycles, %0d won by grants", cyc, st.contests,
           st.contest_grants);
  end_test();
endtask

//------------------------------------------------------------------------------------------------
// Fill the shared entries with ReadShared requests, one at a time so that none is retried, with
// the tracker's pool driving room and admit
task automatic fill_shared(int first_line);
  int filled;

  filled = 0;
  while (pool_room[RPOOL_COH] && filled < 200) begin
    req_tx_q.push_back(mk_req(
                       5'(filled % 16),
                       REQ_READ_SHARED,
                       8'(filled),
                       line_addr_of(
                           first_line + filled, SLICE
                       ),
                       1'b0
                       ));
    filled++;
    wait_trk_count(filled);
    wait_cycles(2);
  end
  wait_cycles(4);
  check(retry_log.size() == 0, "retried while filling");
  check(filled == POOL_SHARED_SIZE && pool_used[POOL_SHARED] == TRK_CNT_W'(POOL_SHARED_SIZE),
        $sformatf("%0d requests filled the shared entries", filled));
endtask

//------------------------------------------------------------------------------------------------
// Four retried requests wait for grants while the retry path is held, so no grant can go out, and
// ten shared entries free. Newcomers of the same pool are admitted beside the waiting requests
// until the unclaimed entries no longer exceed the grants the pool can make (the four owed, which
// GRANT_CAP allows), and the next one waits at its queue head. Once the retry path opens, grants
// flow, entries free one every eight cycles, and every request is accepted exactly once. The pool model checks room and admit every cycle.
task automatic test_admit_beside_retried();
  int total;
  int guard;
  int released;
  int admitted_first;

  begin_test("admit_beside_retried");
  set_out_defaults();
  reset_dut(1'b1, 1'b1);
  use_pool = 1'b1;
  wait_req_credits();
  fill_shared(2000);
  clear_logs();

  for (int a = 0; a < 4; a++) begin
    req_tx_q.push_back(mk_req(
                       5'(a), REQ_READ_UNIQUE, 8'h80 + 8'(a), line_addr_of(2200 + a, SLICE), 1'b0));
  end
  wait_retry_count(4);
  check(count_retry(RTY_CREDIT_GRANT) == 0, "grant without room");
  auto_grant = 1'b1;
  grant_delay_max = 6;

  retry_block = 1'b1;
  for (int i = 0; i < 10; i++) pool_release(POOL_SHARED);
  for (int i = 0; i < 24; i++) begin
    req_tx_q.push_back(
        mk_req(5'(8 + i % 8), REQ_READ_SHARED, 8'hA0 + 8'(i), line_addr_of(2300 + i, SLICE), 1'b0));
  end
  wait_cycles(30);
  admitted_first = trk_req_log.size();
  check(admitted_first == 6, $sformatf(
        "%0d newcomers admitted with 10 entries free and 4 grants owed", admitted_first));
  foreach (trk_req_log[i]) begin
    check(!trk_req_log[i].req.msg.granted && trk_req_log[i].req.msg.txn == 8'hA0 + 8'(i),
          $sformatf("admission %0d out of order", i));
  end
  check(admit_beside_owed == 6, $sformatf("%0d admitted beside owed grants", admit_beside_owed));

  retry_block = 1'b0;
  total = 4 + 24;
  released = 0;
  guard = 0;
  while (trk_req_log.size() < total && guard < 4000) begin
    if (guard % 8 == 0) begin
      pool_release(POOL_SHARED);
      released++;
    end else begin
      wait_cycles(1);
    end
    guard++;
  end
  wait_cycles(20);

  check(trk_req_log.size() == total, $sformatf("%0d of %0d accepted", trk_req_log.size(), total));
  for (int a = 0; a < 4; a++) begin
    check(find_trk_req(5'(a), 8'h80 + 8'(a)) >= 0, $sformatf("retried request %0d lost", a));
  end
  for (int i = 0; i < 24; i++) begin
    check(find_trk_req(5'(8 + i % 8), 8'hA0 + 8'(i)) >= 0, $sformatf("newcomer %0d lost", i));
  end
  foreach (trk_req_log[i]) begin
    check(trk_req_log[i].req.msg.granted == was_retried(
          trk_req_log[i].req.msg.src, trk_req_log[i].req.msg.txn), $sformatf(
          "request %0d granted flag against its retry", i));
  end
  for (int a = 0; a < 32; a++) begin
    for (int c = 0; c < NUM_RCLS; c++) begin
      check(grants_of[a][c] == retries_of[a][c], $sformatf(
            "agent %0d class %0d: %0d retries, %0d grants", a, c, retries_of[a][c], grants_of[a][c]
            ));
    end
  end
  foreach (m_owed[p]) check(m_owed[p] == 0, $sformatf("pool %0d still owes %0d", p, m_owed[p]));
  use_pool = 1'b0;
  end_test();
endtask

//------------------------------------------------------------------------------------------------
// Hold before RetryAck, one request at a time

// Waits at a falling edge until the next rising edge is that of cycle target
task automatic wait_until_cycle(int unsigned target);
  while (cyc < target) @(negedge clk);
endtask

task automatic wait_port_count(int target);
  int guard;
  guard = 0;
  while (port_req_log.size() < target && guard < 200) begin
    @(negedge clk);
    guard++;
  end
  check(port_req_log.size() >= target, $sformatf(
        "REQ port: %0d of %0d requests", port_req_log.size(), target));
endtask

function automatic logic [NUM_RPOOLS-1:0] pool_bit(req_pool_e rpool);
  return NUM_RPOOLS'(1) << rpool;
endfunction

// A request spends one cycle in its class queue before it is head, and its RetryAck one in the
// retry queue, so an I/O head without an entry is answered on the port two cycles after it
// arrived. A coherent or Victim head waits RETRY_HOLD cycles longer. One that finds an entry in
// the last cycle of its hold, after RETRY_HOLD cycles as head, takes it without a RetryAck, and
// one that finds it a cycle later has already been retried.
task automatic test_retry_hold();
  req_msg_t msgs[$];
  int entry_after[$];
  int unsigned arrive;
  int unsigned expect_cyc;
  req_pool_e rpool;

  begin_test("retry_hold");
  set_out_defaults();

  msgs = '{
      mk_req(5'd16, REQ_IO_READ, 8'h21, line_addr_of(2100, SLICE), 1'b0),
      mk_req(5'd17, REQ_IO_WRITE, 8'h22, line_addr_of(2101, SLICE), 1'b0),
      mk_req(5'd3, REQ_READ_SHARED, 8'h23, line_addr_of(2102, SLICE), 1'b0),
      mk_req(5'd5, REQ_VICTIM_DIRTY, 8'h24, line_addr_of(2103, SLICE), 1'b0)
  };
  foreach (msgs[m]) begin
    reset_dut(1'b1, 1'b1);
    room = '0;
    wait_req_credits();
    req_tx_q.push_back(msgs[m]);
    wait_retry_count(1);
    wait_cycles(4);
    check(port_req_log.size() == 1 && retry_log.size() == 1 && trk_req_log.size() == 0,
          $sformatf("request %0d: port, retry path and tracker traffic", m));
    if (port_req_log.size() == 1 && retry_log.size() == 1) begin
      arrive = port_req_log[0].cyc;
      expect_cyc = arrive + 2 + ((ref_class(msgs[m].opcode) == CLS_IO) ? 0 : RETRY_HOLD);
      check(retry_log[0].msg.opcode == RTY_RETRY_ACK && retry_log[0].msg.tgt == msgs[m].src &&
            retry_log[0].msg.txn == msgs[m].txn, $sformatf("request %0d RetryAck fields", m));
      check(retry_log[0].cyc == expect_cyc, $sformatf(
            "request %0d (%s) arrived in cycle %0d, RetryAck in %0d, expected %0d", m,
            msgs[m].opcode.name(), arrive, retry_log[0].cyc, expect_cyc));
    end
  end

  // Coherent and Victim heads that find an entry late in their hold
  entry_after = '{RETRY_HOLD / 2, RETRY_HOLD, RETRY_HOLD + 1};
  for (int m = 2; m < 4; m++) begin
    foreach (entry_after[k]) begin
      reset_dut(1'b1, 1'b1);
      room = '0;
      wait_req_credits();
      rpool = ref_rpool(msgs[m].opcode, msgs[m].src);
      req_tx_q.push_back(msgs[m]);
      wait_port_count(1);
      arrive = port_req_log[0].cyc;
      wait_until_cycle(arrive + 1 + entry_after[k]);
      room = pool_bit(rpool);
      wait_cycles(8);
      room = '0;
      wait_cycles(2);
      if (entry_after[k] <= RETRY_HOLD) begin
        check(trk_req_log.size() == 1 && trk_req_log[0].cyc == arrive + 1 + entry_after[k] &&
              !trk_req_log[0].req.msg.granted, $sformatf(
              "%s with an entry after %0d cycles as head not accepted at once",
              msgs[m].opcode.name(), entry_after[k]));
        check(retry_log.size() == 0, $sformatf(
              "%s retried though it found an entry after %0d cycles", msgs[m].opcode.name(),
              entry_after[k]));
      end else begin
        check(trk_req_log.size() == 0, $sformatf("%s accepted after its RetryAck",
                                                 msgs[m].opcode.name()));
        check(retry_log.size() >= 1 && retry_log[0].msg.opcode == RTY_RETRY_ACK &&
              retry_log[0].cyc == arrive + 2 + RETRY_HOLD, $sformatf(
              "%s not retried at the end of its hold", msgs[m].opcode.name()));
      end
    end
  end
  end_test();
endtask

//------------------------------------------------------------------------------------------------
// While a coherent head waits out its hold, other heads go past it: a Victim with room is taken
// at once, and I/O writes and reads of both agents without room are retried back to back, each
// two cycles after it arrived. The coherent head is still retried at the end of its own hold.
task automatic test_hold_others_pass();
  req_msg_t coh;
  req_msg_t others[$];
  int unsigned arrive;
  int index;
  int port_index;

  begin_test("hold_others_pass");
  set_out_defaults();
  reset_dut(1'b1, 1'b1);
  room = pool_bit(RPOOL_VICTIM);
  wait_req_credits();

  coh = mk_req(5'd4, REQ_READ_UNIQUE, 8'h30, line_addr_of(2150, SLICE), 1'b0);
  req_tx_q.push_back(coh);
  wait_port_count(1);
  wait_cycles(3);
  others = '{
      mk_req(5'd6, REQ_VICTIM_CLEAN, 8'h31, line_addr_of(2151, SLICE), 1'b0),
      mk_req(5'd16, REQ_IO_WRITE, 8'h32, line_addr_of(2152, SLICE), 1'b0),
      mk_req(5'd17, REQ_IO_READ, 8'h33, line_addr_of(2153, SLICE), 1'b0),
      mk_req(5'd17, REQ_IO_WRITE_PARTIAL, 8'h34, line_addr_of(2154, SLICE), 1'b0),
      mk_req(5'd16, REQ_IO_READ, 8'h35, line_addr_of(2155, SLICE), 1'b0),
      mk_req(5'd16, REQ_IO_WRITE, 8'h36, line_addr_of(2156, SLICE), 1'b0)
  };
  foreach (others[i]) req_tx_q.push_back(others[i]);
  wait_retry_count(others.size() - 1);
  wait_cycles(4);
  check(port_req_log.size() == 1 + others.size(), "requests at the port");
  check(count_retry(RTY_RETRY_ACK) == others.size() - 1 && !was_retried(coh.src, coh.txn),
        "RetryAcks before the coherent head's hold ended");

  foreach (others[i]) begin
    port_index = -1;
    foreach (port_req_log[j]) if (port_req_log[j].msg == others[i]) port_index = j;
    if (port_index < 0) continue;
    arrive = port_req_log[port_index].cyc;
    if (ref_class(others[i].opcode) == CLS_VICTIM) begin
      index = find_trk_req(others[i].src, others[i].txn);
      check(index >= 0 && trk_req_log[index].cyc == arrive + 1,
            "Victim held behind the coherent head");
    end else begin
      index = -1;
      foreach (retry_log[j]) if (retry_log[j].msg.tgt == others[i].src &&
                                  retry_log[j].msg.txn == others[i].txn) index = j;
      check(index >= 0 && retry_log[index].cyc == arrive + 2, $sformatf(
            "%s of agent %0d arrived in cycle %0d, RetryAck in %0d", others[i].opcode.name(),
            others[i].src, arrive, (index >= 0) ? retry_log[index].cyc : -1));
    end
  end

  wait_retry_count(others.size());
  wait_cycles(2);
  index = -1;
  foreach (retry_log[j]) if (retry_log[j].msg.tgt == coh.src && retry_log[j].msg.txn == coh.txn)
    index = j;
  check(index >= 0 && retry_log[index].cyc == port_req_log[0].cyc + 2 + RETRY_HOLD, $sformatf(
        "coherent head arrived in cycle %0d, RetryAck in %0d", port_req_log[0].cyc,
        (index >= 0) ? retry_log[index].cyc : -1));
  check(find_trk_req(coh.src, coh.txn) < 0, "coherent head accepted without room");
  end_test();
endtask

//------------------------------------------------------------------------------------------------
// A Victim head and a coherent head wait for entries and get them in the same cycle. The class
// arbiter's last turn went to a coherent request, so the Victim has the next turn, and the coherent
// head goes first only while it has waited at least one cycle and the Victim fewer than
// VICTIM_YIELD. Each case starts from reset and sends the Victim one cycle before the coherent
// request, so the Victim has always waited one cycle longer.
task automatic test_victim_yield();
  int coh_waits[$];
  req_msg_t victim;
  req_msg_t coh;
  int unsigned victim_arrive;
  int unsigned coh_arrive;
  int unsigned entry_cyc;
  int victim_waited;
  int coh_waited;
  bit expect_coh_first;
  int vi;
  int ci;

  begin_test("victim_yield");
  set_out_defaults();
  coh_waits = '{0, 1, VICTIM_YIELD - 2, VICTIM_YIELD - 1, VICTIM_YIELD + 2};
  foreach (coh_waits[k]) begin
    reset_dut(1'b1, 1'b1);
    room = '0;
    wait_req_credits();

    // The class arbiter's last turn goes to a coherent request
    room = pool_bit(RPOOL_COH);
    req_tx_q.push_back(mk_req(5'd1, REQ_READ_SHARED, 8'h50, line_addr_of(2200, SLICE), 1'b0));
    wait_trk_count(1);
    room = '0;
    wait_cycles(2);
    clear_logs();

    victim = mk_req(5'd2, REQ_VICTIM_DIRTY, 8'h51, line_addr_of(2201, SLICE), 1'b0);
    coh = mk_req(5'd3, REQ_READ_UNIQUE, 8'h52, line_addr_of(2202, SLICE), 1'b0);
    req_tx_q.push_back(victim);
    req_tx_q.push_back(coh);
    wait_port_count(2);
    check(port_req_log[0].msg == victim && port_req_log[1].msg == coh, "arrival order");
    victim_arrive = port_req_log[0].cyc;
    coh_arrive = port_req_log[1].cyc;
    entry_cyc = coh_arrive + 1 + coh_waits[k];
    victim_waited = int'(entry_cyc - victim_arrive) - 1;
    coh_waited = int'(entry_cyc - coh_arrive) - 1;
    wait_until_cycle(entry_cyc);
    room = pool_bit(RPOOL_COH) | pool_bit(RPOOL_VICTIM);
    wait_cycles(6);
    room = '0;

    expect_coh_first = (coh_waited >= 1) && (victim_waited < int'(VICTIM_YIELD));
    vi = find_trk_req(victim.src, victim.txn);
    ci = find_trk_req(coh.src, coh.txn);
    check(vi >= 0 && ci >= 0 && retry_log.size() == 0, $sformatf(
          "Victim waited %0d, coherent %0d: both must be accepted", victim_waited, coh_waited));
    if (vi >= 0 && ci >= 0) begin
      check(expect_coh_first ? (trk_req_log[ci].cyc == entry_cyc &&
                                trk_req_log[vi].cyc == entry_cyc + 1) :
                               (trk_req_log[vi].cyc == entry_cyc &&
                                trk_req_log[ci].cyc == entry_cyc + 1), $sformatf(
            {"Victim waited %0d, coherent %0d: Victim accepted in cycle %0d, coherent in %0d, ",
             "entries from %0d, %s expected first"},
            victim_waited, coh_waited, trk_req_log[vi].cyc, trk_req_log[ci].cyc, entry_cyc,
            expect_coh_first ? "coherent" : "Victim"));
    end
  end
  end_test();
endtask

//------------------------------------------------------------------------------------------------
// Six coherent requests are retried and the pool gets room, while the agents hold their resends.
// Exactly GRANT_CAP grants go out and then none, though four more are owed. A resend accepted and
// a resend refused each let exactly one more grant go, after them. The I/O read pool is granted
// while the coherent pool sits at its cap.
task automatic test_grant_cap();
  int coh_grants;
  int io_grants;
  int unsigned spent_cyc;
  agent_id_t granted_agents[$];
  req_msg_t msg;

  begin_test("grant_cap");
  set_out_defaults();
  reset_dut(1'b1, 1'b1);
  room = '0;
  wait_req_credits();

  for (int a = 0; a < 6; a++) begin
    req_tx_q.push_back(
        mk_req(5'(a), REQ_READ_UNIQUE, 8'h70 + 8'(a), line_addr_of(2300 + a, SLICE), 1'b0));
  end
  req_tx_q.push_back(mk_req(5'd16, REQ_IO_READ, 8'h7A, line_addr_of(2310, SLICE), 1'b0));
  wait_retry_count(7);
  check(count_retry(RTY_RETRY_ACK) == 7 && trk_req_log.size() == 0, "requests not all retried");

  room = pool_bit(RPOOL_COH);
  wait_cycles(60);
  foreach (retry_log[i]) begin
    if (retry_log[i].msg.opcode == RTY_CREDIT_GRANT) granted_agents.push_back(retry_log[i].msg.tgt);
  end
  check(granted_agents.size() == GRANT_CAP, $sformatf(
        "%0d coherent grants with six owed and none spent", granted_agents.size()));
  foreach (grant_log[i]) check(grant_log[i].rpool == RPOOL_COH, "grant pool");

  // The I/O read pool is not held up by the coherent pool's cap
  room = pool_bit(RPOOL_COH) | pool_bit(RPOOL_IO_READ);
  wait_cycles(10);
  coh_grants = 0;
  io_grants = 0;
  foreach (grant_log[i]) begin
    if (grant_log[i].rpool == RPOOL_COH) coh_grants++;
    if (grant_log[i].rpool == RPOOL_IO_READ) io_grants++;
  end
  check(coh_grants == GRANT_CAP && io_grants == 1, $sformatf(
        "%0d coherent and %0d I/O read grants", coh_grants, io_grants));

  // One resend accepted: one more grant, after it
  if (granted_agents.size() > 1) begin
    msg = retried_q[granted_agents[0]][CLS_COH].pop_front();
    msg.granted = 1'b1;
    req_tx_q.push_back(msg);
    wait_trk_count(1);
    spent_cyc = trk_req_log[0].cyc;
    wait_cycles(20);
    coh_grants = 0;
    foreach (grant_log[i]) begin
      if (grant_log[i].rpool == RPOOL_COH) begin
        coh_grants++;
        if (coh_grants > GRANT_CAP) check(grant_log[i].cyc > spent_cyc, "grant before the spend");
      end
    end
    check(coh_grants == GRANT_CAP + 1, $sformatf("%0d coherent grants after one resend",
                                                 coh_grants));

    // One resend refused: its claim comes back and one more grant goes
    msg = spoil(retried_q[granted_agents[1]][CLS_COH].pop_front());
    msg.granted = 1'b1;
    req_tx_q.push_back(msg);
    wait_cycles(20);
    check(cancel_log.size() == 1 && out_rsp_log.size() == 1, "refused resend");
    coh_grants = 0;
    foreach (grant_log[i]) begin
      if (grant_log[i].rpool == RPOOL_COH) begin
        coh_grants++;
        if (coh_grants > GRANT_CAP + 1 && cancel_log.size() != 0)
          check(grant_log[i].cyc > cancel_log[0].cyc, "grant before the cancel");
      end
    end
    check(coh_grants == GRANT_CAP + 2, $sformatf("%0d coherent grants after a refused resend",
                                                 coh_grants));
  end
  room = '0;
  end_test();
endtask

//------------------------------------------------------------------------------------------------
// The tracker's pool accounting drives room and admit. With the shared entries full, six
// coherent requests are retried and four shared entries free one at a time, each taken by a
// grant, which brings the pool to its cap of unspent grants with two still owed. A new request
// then takes the next freed entry though grants are owed, because the pool can make none. After
// one resend the pool is below its cap again, and the next freed entry goes to a grant while a
// new request waits out its hold and is retried. The pool model checks room and admit every cycle.
task automatic test_admit_at_cap();
  int index;
  int coh_grants;
  req_msg_t msg;
  req_msg_t first_new;
  req_msg_t second_new;

  begin_test("admit_at_cap");
  set_out_defaults();
  reset_dut(1'b1, 1'b1);
  use_pool = 1'b1;
  wait_req_credits();
  fill_shared(3000);
  clear_logs();

  for (int a = 0; a < 6; a++) begin
    req_tx_q.push_back(
        mk_req(5'(a), REQ_READ_UNIQUE, 8'h80 + 8'(a), line_addr_of(3200 + a, SLICE), 1'b0));
  end
  wait_retry_count(6);
  for (int i = 0; i < int'(GRANT_CAP); i++) begin
    pool_release(POOL_SHARED);
    wait_cycles(4);
  end
  check(count_retry(RTY_CREDIT_GRANT) == GRANT_CAP, $sformatf(
        "%0d grants from %0d freed entries", count_retry(RTY_CREDIT_GRANT), GRANT_CAP));
  check(int'(pool_grant_shr[RPOOL_COH]) == int'(GRANT_CAP) && m_owed[RPOOL_COH] == 6 - GRANT_CAP,
        "claims and grants owed at the cap");

  // At the cap a new request takes the freed entry
  first_new = mk_req(5'd8, REQ_READ_SHARED, 8'hB0, line_addr_of(3300, SLICE), 1'b0);
  req_tx_q.push_back(first_new);
  wait_cycles(4);
  check(trk_req_log.size() == 0, "new request accepted with no entry free");
  pool_release(POOL_SHARED);
  wait_trk_count(1);
  check(trk_req_log.size() == 1 && trk_req_log[0].req.msg == first_new,
        "new request not accepted beside owed grants at the cap");
  check(!was_retried(first_new.src, first_new.txn), "new request retried at the cap");
  check(count_retry(RTY_CREDIT_GRANT) == GRANT_CAP, "grant made at the cap");
  check(admit_at_cap == 1, $sformatf("%0d admissions at the cap", admit_at_cap));

  // One resend brings the pool below its cap, and the next freed entry goes to a grant
  index = -1;
  foreach (retry_log[i]) if (index < 0 && retry_log[i].msg.opcode == RTY_CREDIT_GRANT) index = i;
  msg = retried_q[retry_log[index].msg.tgt][CLS_COH].pop_front();
  msg.granted = 1'b1;
  req_tx_q.push_back(msg);
  wait_trk_count(2);
  check(trk_req_log[1].req.msg.granted, "resend");
  second_new = mk_req(5'd9, REQ_READ_SHARED, 8'hB1, line_addr_of(3301, SLICE), 1'b0);
  req_tx_q.push_back(second_new);
  wait_cycles(4);
  pool_release(POOL_SHARED);
  wait_cycles(6);
  check(count_retry(RTY_CREDIT_GRANT) == GRANT_CAP + 1, $sformatf(
        "%0d grants after a resend and a freed entry", count_retry(RTY_CREDIT_GRANT)));
  check(find_trk_req(second_new.src, second_new.txn) < 0,
        "new request took the entry that a grant could");
  wait_retry_count(6 + GRANT_CAP + 2);
  check(was_retried(second_new.src, second_new.txn), "second new request not retried");
  use_pool = 1'b0;
  end_test();
endtask

//------------------------------------------------------------------------------------------------
// Shared entries are full of caching agents' reads. Agent 16 holds its whole write reserve, its
// read and a read of agent 17 are retried in class IO read, and a write entry frees. The freed
// entry serves agent 16's next write only and gives no grant to the reads, which are granted in
// turn from freed shared entries. A granted write from an agent that holds only a read grant is
// refused and keeps that grant.
task automatic test_io_read_class();
  int index;
  int grants;

  begin_test("io_read_class");
  set_out_defaults();
  reset_dut(1'b1, 1'b1);
  use_pool = 1'b1;
  wait_req_credits();
  fill_shared(2400);
  clear_logs();

  for (int w = 0; w < RSV_IO; w++) begin
    req_tx_q.push_back(mk_req(5'd16, REQ_IO_WRITE, 8'h10 + 8'(w), line_addr_of(2600 + w, SLICE),
                              1'b0));
  end
  wait_trk_count(RSV_IO);
  wait_cycles(4);
  foreach (trk_req_log[i]) check(trk_req_log[i].req.rpool == RPOOL_IO0, "write pool");
  check(pool_used[POOL_IO0] == TRK_CNT_W'(RSV_IO) && !pool_room[RPOOL_IO0], "write reserve full");

  req_tx_q.push_back(mk_req(5'd16, REQ_IO_READ, 8'h30, line_addr_of(2700, SLICE), 1'b0));
  req_tx_q.push_back(mk_req(5'd17, REQ_IO_READ, 8'h31, line_addr_of(2701, SLICE), 1'b0));
  wait_retry_count(2);
  check(retry_log[0].msg.cls == CLS_IO_READ && retry_log[0].msg.tgt == 5'd16 &&
        retry_log[1].msg.cls == CLS_IO_READ && retry_log[1].msg.tgt == 5'd17,
        "reads retried in class IO read");

  // A write entry frees: no grant, and the next write is accepted into it
  pool_release(POOL_IO0);
  wait_cycles(20);
  check(count_retry(RTY_CREDIT_GRANT) == 0, "a freed write entry granted a read");
  check(pool_room[RPOOL_IO0] && !pool_room[RPOOL_IO_READ], "room after the write entry freed");
  req_tx_q.push_back(mk_req(5'd16, REQ_IO_WRITE, 8'h18, line_addr_of(2608, SLICE), 1'b0));
  wait_trk_count(RSV_IO + 1);
  index = find_trk_req(5'd16, 8'h18);
  check(index >= 0 && !trk_req_log[index].req.msg.granted && !was_retried(5'd16, 8'h18),
        "write not accepted at once");
  check(pool_used[POOL_IO0] == TRK_CNT_W'(RSV_IO), "write charged outside its reserve");

  // A shared entry frees: the read of agent 16 is granted
  pool_release(POOL_SHARED);
  wait_retry_count(3);
  wait_cycles(4);
  check(retry_log[2].msg.opcode == RTY_CREDIT_GRANT && retry_log[2].msg.cls == CLS_IO_READ &&
        retry_log[2].msg.tgt == 5'd16, "grant of the read");

  // Agent 16 tries to spend it on a write, which is refused, then on the read
  req_tx_q.push_back(mk_req(5'd16, REQ_IO_WRITE, 8'h19, line_addr_of(2609, SLICE), 1'b1));
  wait_cycles(10);
  check(find_trk_req(5'd16, 8'h19) < 0, "write accepted on a read grant");
  check(out_rsp_log.size() == 1 && out_rsp_log[0].msg.opcode == RSP_ERR &&
        out_rsp_log[0].msg.tgt == 5'd16 && out_rsp_log[0].msg.txn == 8'h19, "write refused");
  check(cancel_log.size() == 0, "the refused write cancelled the read's claim");
  req_tx_q.push_back(mk_req(5'd16, REQ_IO_READ, 8'h30, line_addr_of(2700, SLICE), 1'b1));
  wait_trk_count(RSV_IO + 2);
  index = find_trk_req(5'd16, 8'h30);
  check(index >= 0 && trk_req_log[index].req.rpool == RPOOL_IO_READ, "granted read");

  // Agent 17's read follows on the next shared entry
  auto_grant = 1'b1;
  pool_release(POOL_SHARED);
  wait_trk_count(RSV_IO + 3);
  wait_cycles(10);
  index = find_trk_req(5'd17, 8'h31);
  check(index >= 0 && trk_req_log[index].req.msg.granted, "agent 17 read");
  grants = 0;
  foreach (retry_log[i]) begin
    if (retry_log[i].msg.opcode == RTY_CREDIT_GRANT) begin
      grants++;
      check(retry_log[i].msg.cls == CLS_IO_READ, "grant class");
    end
  end
  check(grants == 2, $sformatf("%0d grants for two reads", grants));
  check(retries_of[16][CLS_IO] == 0 && retries_of[17][CLS_IO] == 0, "a write was retried");
  use_pool = 1'b0;
  end_test();
endtask

//------------------------------------------------------------------------------------------------
task automatic test_inbound_rsp();
  rsp_msg_t msg;
  rsp_msg_t acks[$];
  int n_sent;

  begin_test("inbound_rsp");
  set_out_defaults();
  reset_dut(1'b1, 1'b1);
  wait_cycles(12);

  msg = '0;
  msg.src = 5'd3;
  msg.tgt = HOME_ID;
  msg.opcode = RSP_COMP_ACK;
  msg.txn = 8'd7;
  rsp_tx_q.push_back(msg);
  msg.src = 5'd4;
  msg.opcode = RSP_SNP_RESP;
  msg.txn = 8'd9;
  msg.state = GS_I;
  rsp_tx_q.push_back(msg);
  msg.src = 5'd5;
  msg.opcode = RSP_INV_ACK;
  rsp_tx_q.push_back(msg);
  msg.opcode = RSP_COMP_ACK;
  msg.txn = 8'h85;
  rsp_tx_q.push_back(msg);
  msg.opcode = RSP_UPG_ACK;
  msg.txn = 8'h05;
  rsp_tx_q.push_back(msg);
  n_sent = 5;
  wait_cycles(15);

  check(trk_rsp_log.size() == 1 && trk_rsp_log[0].msg.src == 5'd3 && trk_rsp_log[0].msg.txn == 8'd7,
        "COMP_ACK to the tracker");
  check(snp_rsp_log.size() == 1 && snp_rsp_log[0].msg.src == 5'd4 && snp_rsp_log[0].msg.txn == 8'd9,
        "SNP_RESP to the snoop engine");
  check(count_err(ing_err_log, ERR_PROTO) == 3, $sformatf(
        "%0d ingress protocol errors", count_err(ing_err_log, ERR_PROTO)));
  // the line of the named entry, and none for a transaction beyond the entries
  if (ing_err_log.size() == 3) begin
    check(ing_err_log[0].err.line_addr == entry_line(7'd9) && ing_err_log[0].err.agent == 5'd5,
          "INV_ACK error line and agent");
    check(ing_err_log[1].err.line_addr == '0, "error line of a transaction beyond the entries");
    check(ing_err_log[2].err.line_addr == entry_line(7'd5), "UPG_ACK error line");
  end
  check(count_err(snp_err_log, ERR_PROTO) == 1, "snoop response for an entry owing nothing");

  // A burst past the queue depth drains through returned credits
  for (int i = 0; i < 20; i++) begin
    msg = '0;
    msg.src = 5'(i % 16);
    msg.tgt = HOME_ID;
    msg.opcode = RSP_COMP_ACK;
    msg.txn = 8'(i);
    acks.push_back(msg);
    rsp_tx_q.push_back(msg);
  end
  n_sent += 20;
  wait_cycles(60);
  check(trk_rsp_log.size() == 21, $sformatf("%0d COMP_ACKs delivered", trk_rsp_log.size()));
  for (int i = 0; i < 20 && i + 1 < trk_rsp_log.size(); i++) begin
    check(trk_rsp_log[i+1].msg == acks[i], $sformatf("COMP_ACK %0d", i));
  end
  check(rsp_crd_total == RSP_IN_DEPTH + n_sent, $sformatf("RSP credits %0d", rsp_crd_total));
  end_test();
endtask

//------------------------------------------------------------------------------------------------
task automatic test_inbound_dat();
  dat_msg_t msg;
  dat_msg_t stream[$];
  int n_sent;

  begin_test("inbound_dat");
  set_out_defaults();
  reset_dut(1'b1, 1'b1);
  trk_ok_tab[9][4]  = 1'b1;
  trk_ok_tab[10][6] = 1'b1;
  wait_cycles(12);

  msg = '0;
  msg.src = 5'd4;
  msg.tgt = HOME_ID;
  msg.opcode = DAT_WR_DATA;
  msg.txn = 8'd9;
  msg.beat = 1'b0;
  msg.be = 32'h0000_FFFF;
  msg.data = {8{32'hDEAD_0000}};
  dat_tx_q.push_back(msg);
  msg.beat = 1'b1;
  msg.be = 32'hFFFF_0000;
  msg.poison = 1'b1;
  msg.data = {8{32'hBEEF_0001}};
  dat_tx_q.push_back(msg);
  msg.src = 5'd5;
  dat_tx_q.push_back(msg);
  msg.src = 5'd4;
  msg.opcode = DAT_COMP_DATA;
  dat_tx_q.push_back(msg);
  msg.opcode = DAT_FWD_DATA;
  dat_tx_q.push_back(msg);
  msg.opcode = DAT_WR_DATA;
  msg.txn = 8'h89;
  dat_tx_q.push_back(msg);
  n_sent = 6;
  wait_cycles(20);

  check(buf_wr_log.size() == 2, $sformatf("%0d buffer writes", buf_wr_log.size()));
  if (buf_wr_log.size() >= 2) begin
    check(
        buf_wr_log[0].wr.slot == 9 && buf_wr_log[0].wr.beat == 0 && buf_wr_log[0].wr.be == 32'h0000_FFFF &&
          buf_wr_log[0].wr.data == {8{32'hDEAD_0000}} && !buf_wr_log[0].wr.poison,
        "beat 0 write");
    check(
        buf_wr_log[1].wr.slot == 9 && buf_wr_log[1].wr.beat == 1 && buf_wr_log[1].wr.be == 32'hFFFF_0000 &&
          buf_wr_log[1].wr.data == {8{32'hBEEF_0001}} && buf_wr_log[1].wr.poison,
        "beat 1 write");
  end
  check(dat_done_log.size() == 2, "data done pulses");
  foreach (dat_done_log[i]) begin
    check(
        dat_done_log[i].cyc == buf_wr_log[i].cyc && dat_done_log[i].done.trk_id == 9 &&
          dat_done_log[i].done.opcode == DAT_WR_DATA && dat_done_log[i].done.src == 4 &&
          dat_done_log[i].done.beat == 1'(i),
        $sformatf("data done %0d", i));
  end
  check(count_err(ing_err_log, ERR_PROTO) == 4, $sformatf(
        "%0d protocol errors", count_err(ing_err_log, ERR_PROTO)));
  foreach (ing_err_log[i]) begin
    check(ing_err_log[i].source == 2 && ing_err_log[i].err.line_addr == ((i == 3) ? '0 : entry_line(7'd9)),
          $sformatf("data error %0d line %h", i, ing_err_log[i].err.line_addr));
  end

  // A stream against a busy buffer is written once per beat, each beat index in arrival order.
  // Beats 0 and 1 sit in different banks, so one may pass the other.
  clear_logs();
  buf_random = 1'b1;
  for (int i = 0; i < 24; i++) begin
    msg = '0;
    msg.src = 5'd6;
    msg.tgt = HOME_ID;
    msg.opcode = DAT_WR_DATA;
    msg.txn = 8'd10;
    msg.beat = 1'(i);
    msg.be = 32'(i * 32'h0101_0101);
    msg.data = {8{32'(i)}};
    stream.push_back(msg);
    dat_tx_q.push_back(msg);
  end
  n_sent += 24;
  wait_cycles(150);
  check(buf_wr_log.size() == 24, $sformatf("%0d stream writes", buf_wr_log.size()));
  for (int b = 0; b < 2; b++) begin
    dat_msg_t sent_beats[$];
    buf_wr_t  written_beats[$];
    sent_beats = stream.find(m) with (m.beat == 1'(b));
    foreach (buf_wr_log[i]) if (buf_wr_log[i].wr.beat == 1'(b)) written_beats.push_back(buf_wr_log[i].wr);
    for (int i = 0; i < sent_beats.size() && i < written_beats.size(); i++) begin
      check(written_beats[i].data == sent_beats[i].data && written_beats[i].be == sent_beats[i].be &&
              written_beats[i].slot == 10,
            $sformatf("stream beat %0d write %0d", b, i));
    end
  end
  check(dat_done_log.size() == 24, "stream done pulses");
  foreach (dat_done_log[i]) begin
    if (i < buf_wr_log.size()) begin
      check(dat_done_log[i].cyc == buf_wr_log[i].cyc && dat_done_log[i].done.beat == buf_wr_log[i].wr.beat,
            $sformatf("stream done %0d", i));
    end
  end
  check(dat_crd_total == DAT_IN_DEPTH + n_sent, $sformatf("DAT credits %0d", dat_crd_total));
  check(ing_err_log.size() == 0, "stream errors");
  end_test();
endtask

//------------------------------------------------------------------------------------------------
// Beats blocked by memory read data wait while later beats in free banks are written
task automatic test_inbound_dat_bank();
  dat_msg_t msg;
  int n_sent;

  begin_test("inbound_dat_bank");
  set_out_defaults();
  reset_dut(1'b1, 1'b1);
  trk_ok_tab[5][4] = 1'b1;
  trk_ok_tab[7][6] = 1'b1;
  trk_ok_tab[9][4] = 1'b1;
  wait_cycles(12);

  // Bank 1 (beat 0 of odd slots) busy: both beat 1s go first, then the beat 0s in age order
  buf_block_bank = 1;
  msg = '0;
  msg.tgt = HOME_ID;
  msg.opcode = DAT_WR_DATA;
  msg.be = '1;
  for (int i = 0; i < 4; i++) begin
    msg.src  = (i < 2) ? 5'd4 : 5'd6;
    msg.txn  = (i < 2) ? 8'd5 : 8'd7;
    msg.beat = 1'(i);
    msg.data = {8{32'(16 + i)}};
    dat_tx_q.push_back(msg);
  end
  n_sent = 4;
  wait_cycles(20);
  check(buf_wr_log.size() == 2, $sformatf("%0d writes while bank 1 is busy", buf_wr_log.size()));
  buf_block_bank = -1;
  wait_cycles(10);
  check(buf_wr_log.size() == 4, $sformatf("%0d writes", buf_wr_log.size()));
  if (buf_wr_log.size() == 4) begin
    check(buf_wr_log[0].wr.slot == 5 && buf_wr_log[0].wr.beat == 1 &&
            buf_wr_log[1].wr.slot == 7 && buf_wr_log[1].wr.beat == 1 &&
            buf_wr_log[2].wr.slot == 5 && buf_wr_log[2].wr.beat == 0 &&
            buf_wr_log[3].wr.slot == 7 && buf_wr_log[3].wr.beat == 0 &&
            buf_wr_log[2].wr.data == {8{32'd16}} && buf_wr_log[3].wr.data == {8{32'd18}},
          "write order");
  end
  check(dat_done_log.size() == 4, "done pulses");
  foreach (dat_done_log[i]) begin
    if (i < buf_wr_log.size()) begin
      check(dat_done_log[i].cyc == buf_wr_log[i].cyc && dat_done_log[i].done.trk_id == buf_wr_log[i].wr.slot &&
              dat_done_log[i].done.beat == buf_wr_log[i].wr.beat &&
              dat_done_log[i].done.src == ((buf_wr_log[i].wr.slot == 5) ? 5'd4 : 5'd6),
            $sformatf("done %0d", i));
    end
  end
  check(ing_err_log.size() == 0, "no error");

  // A repeat of a beat waits for the held one and is then written after it
  clear_logs();
  buf_block_bank = 3;
  msg.src = 5'd4;
  msg.txn = 8'd9;
  msg.beat = 1'b1;
  msg.data = {8{32'd30}};
  dat_tx_q.push_back(msg);
  msg.data = {8{32'd31}};
  dat_tx_q.push_back(msg);
  n_sent += 2;
  wait_cycles(20);
  check(buf_wr_log.size() == 0, "repeat waits");
  buf_block_bank = -1;
  wait_cycles(10);
  check(buf_wr_log.size() == 2 && buf_wr_log[0].wr.data == {8{32'd30}} && buf_wr_log[1].wr.data == {8{32'd31}},
        "repeat written in order");

  // The tracker holds beat 0 and beat 1 is held here, so a second beat 0 is stray and dropped
  clear_logs();
  trk_beats_tab[9] = 2'b01;
  buf_block_bank = 3;
  msg.beat = 1'b1;
  msg.data = {8{32'd40}};
  dat_tx_q.push_back(msg);
  msg.beat = 1'b0;
  msg.data = {8{32'd41}};
  dat_tx_q.push_back(msg);
  n_sent += 2;
  wait_cycles(20);
  buf_block_bank = -1;
  wait_cycles(10);
  check(buf_wr_log.size() == 1 && buf_wr_log[0].wr.beat == 1 && buf_wr_log[0].wr.data == {8{32'd40}},
        "held beat written, stray beat dropped");
  check(count_err(ing_err_log, ERR_PROTO) == 1, $sformatf(
        "%0d protocol errors", count_err(ing_err_log, ERR_PROTO)));
  check(dat_crd_total == DAT_IN_DEPTH + n_sent, $sformatf("DAT credits %0d", dat_crd_total));
  end_test();
endtask

//------------------------------------------------------------------------------------------------
// A WR_DATA beat 0 repeated after the first one, with zero to four idle cycles between them and
// beat 1 last. The tracker model records written beats, so the repeat must be dropped once the
// first beat 0 is written, also when that beat waited in the held set for its bank.
task automatic test_inbound_dat_repeat();
  dat_msg_t msg;
  int n_sent;

  begin_test("inbound_dat_repeat");
  set_out_defaults();
  reset_dut(1'b1, 1'b1);
  trk_beats_follow = 1'b1;
  wait_cycles(12);
  n_sent = 0;

  // Rounds 0-4 with free banks, 5-9 with beat 0 blocked, the rest with R in random banks
  for (int round = 0; round < 30; round++) begin
    int gap;
    bit blocked;
    trk_id_t slot;
    agent_id_t src;
    buf_wr_t beat0_writes[$];
    buf_wr_t beat1_writes[$];

    gap = round % 5;
    blocked = (round / 5 == 1);
    slot = trk_id_t'(20 + round);
    src = agent_id_t'(round % 16);
    trk_ok_tab[slot][src] = 1'b1;
    clear_logs();
    buf_random = (round >= 10);
    buf_block_bank = blocked ? int'(slot[0]) : -1;

    msg = '0;
    msg.src = src;
    msg.tgt = HOME_ID;
    msg.opcode = DAT_WR_DATA;
    msg.txn = 8'(slot);
    msg.beat = 1'b0;
    msg.be = 32'h00FF_FF00;
    msg.data = {8{32'hF000_0000 | 32'(round)}};
    dat_tx_q.push_back(msg);
    wait_cycles(gap);
    msg.be = '1;
    msg.data = {8{32'h0BAD_0000 | 32'(round)}};
    dat_tx_q.push_back(msg);
    msg.beat = 1'b1;
    msg.be = 32'hFFFF_0000;
    msg.data = {8{32'h1111_0000 | 32'(round)}};
    dat_tx_q.push_back(msg);
    n_sent += 3;
    if (blocked) begin
      wait_cycles(10);
      check(buf_wr_log.size() <= 1, $sformatf("round %0d: %0d writes while beat 0 is blocked",
                                              round, buf_wr_log.size()));
      buf_block_bank = -1;
    end
    wait_cycles(30);

    foreach (buf_wr_log[i]) begin
      check(buf_wr_log[i].wr.slot == slot, $sformatf("round %0d: write to slot %0d", round,
                                                     buf_wr_log[i].wr.slot));
      if (buf_wr_log[i].wr.beat) beat1_writes.push_back(buf_wr_log[i].wr);
      else beat0_writes.push_back(buf_wr_log[i].wr);
    end
    check(beat0_writes.size() == 1 && beat1_writes.size() == 1, $sformatf(
          "round %0d: %0d writes of beat 0 and %0d of beat 1", round, beat0_writes.size(),
          beat1_writes.size()));
    if (beat0_writes.size() != 0) begin
      check(beat0_writes[0].data == {8{32'hF000_0000 | 32'(round)}} &&
              beat0_writes[0].be == 32'h00FF_FF00,
            $sformatf("round %0d: beat 0 keeps the first bytes", round));
    end
    if (beat1_writes.size() != 0) begin
      check(beat1_writes[0].data == {8{32'h1111_0000 | 32'(round)}} &&
              beat1_writes[0].be == 32'hFFFF_0000, $sformatf("round %0d: beat 1 bytes", round));
    end
    check(dat_done_log.size() == 2, $sformatf("round %0d: %0d done pulses", round,
                                              dat_done_log.size()));
    check(count_err(ing_err_log, ERR_PROTO) == 1, $sformatf(
          "round %0d: %0d protocol errors", round, count_err(ing_err_log, ERR_PROTO)));
    foreach (ing_err_log[i]) begin
      check(ing_err_log[i].source == 2 && ing_err_log[i].err.line_addr == entry_line(slot) &&
              ing_err_log[i].err.agent == src, $sformatf("round %0d: error %0d", round, i));
    end
  end

  buf_random = 1'b0;
  check(dat_crd_total == DAT_IN_DEPTH + n_sent, $sformatf("DAT credits %0d", dat_crd_total));
  end_test();
endtask

//------------------------------------------------------------------------------------------------
function automatic dat_rsp_req_t mk_dat_req(int i);
  dat_rsp_req_t req;
  req.slot = trk_id_t'(3 * i + 1);
  req.tgt = 5'(i % 16);
  req.txn = 8'(8'h80 + i);
  req.opcode = DAT_COMP_DATA;
  req.state = grant_state_e'(i % 4);
  req.ack_cnt = 5'(i % 7);
  return req;
endfunction

function automatic void check_dat_flits(dat_rsp_req_t reqs[$]);
  check(out_dat_log.size() == 2 * reqs.size(), $sformatf(
        "%0d flits for %0d requests", out_dat_log.size(), reqs.size()));
  check(dat_sent_log.size() == reqs.size(), $sformatf("%0d sent pulses", dat_sent_log.size()));
  foreach (reqs[i]) begin
    for (int b = 0; b < 2; b++) begin
      if (2 * i + b < out_dat_log.size()) begin
        dat_msg_t f;
        f = out_dat_log[2*i+b].msg;
        check(
            f.src == HOME_ID && f.tgt == reqs[i].tgt && f.txn == reqs[i].txn && f.opcode == DAT_COMP_DATA &&
              f.state == reqs[i].state && f.ack_cnt == reqs[i].ack_cnt && f.beat == 1'(b) && f.be == '1,
            $sformatf("flit %0d beat %0d header", i, b));
        check(f.data == buf_pattern(reqs[i].slot, 1'(b)) && f.poison == buf_poison(
              reqs[i].slot, 1'(b)), $sformatf("flit %0d beat %0d data", i, b));
      end
    end
    if (i < dat_sent_log.size() && 2 * i + 1 < out_dat_log.size()) begin
      check(dat_sent_log[i].id == reqs[i].slot && dat_sent_log[i].cyc == out_dat_log[2*i+1].cyc,
            $sformatf("sent pulse %0d", i));
    end
  end
endfunction

task automatic test_egress_dat_back_to_back();
  dat_rsp_req_t reqs[$];
  int n;

  begin_test("egress_dat_back_to_back");
  set_out_defaults();
  reset_dut(1'b1, 1'b1);
  wait_cycles(20);
  n = 16;
  for (int i = 0; i < n; i++) begin
    reqs.push_back(mk_dat_req(i));
    trk_dat_q.push_back(mk_dat_req(i));
  end
  wait_cycles(80);
  check_dat_flits(reqs);
  if (out_dat_log.size() == 2 * n) begin
    check(out_dat_log[2*n-1].cyc - out_dat_log[0].cyc == 2 * n - 1, $sformatf(
          "%0d flits took %0d cycles", 2 * n, out_dat_log[2*n-1].cyc - out_dat_log[0].cyc + 1));
  end
  end_test();
endtask

task automatic test_egress_dat_throttled();
  dat_rsp_req_t reqs[$];
  int n;
  int unsigned hold_start;
  int unsigned hold_end;
  int in_hold;

  begin_test("egress_dat_throttled");
  set_out_defaults();
  set_out(CH_DAT, 3, 6);
  reset_dut(1'b1, 1'b1);
  buf_random = 1'b1;
  wait_cycles(5);
  n = 24;
  for (int i = 0; i < n; i++) begin
    reqs.push_back(mk_dat_req(i + 20));
    trk_dat_q.push_back(mk_dat_req(i + 20));
  end
  wait_cycles(30);
  out_hold[CH_DAT] = 1'b1;
  hold_start = cyc;
  wait_cycles(40);
  hold_end = cyc;
  out_hold[CH_DAT] = 1'b0;
  wait_cycles(300);
  check_dat_flits(reqs);

  // Once the credits in hand are spent nothing moves until the fabric returns one
  in_hold = 0;
  foreach (out_dat_log[i]) begin
    if (out_dat_log[i].cyc > hold_start + 4 && out_dat_log[i].cyc < hold_end) in_hold++;
  end
  check(in_hold <= 3, $sformatf("%0d flits while credits were held back", in_hold));
  end_test();
endtask

//------------------------------------------------------------------------------------------------
task automatic test_egress_rsp_arbitration();
  rsp_msg_t trk_msgs[$];
  rsp_msg_t msg;
  int trk_seen;
  int ing_seen;
  int run;
  int last_src;

  begin_test("egress_rsp_arbitration");
  set_out_defaults();
  set_out(CH_RSP, 2, 3);
  reset_dut(1'b1, 1'b1);
  room = '1;
  wait_req_credits();

  for (int i = 0; i < 8; i++) begin
    msg = '0;
    msg.src = 5'd9;
    msg.tgt = 5'(i);
    msg.opcode = RSP_COMP;
    msg.txn = 8'h50 + 8'(i);
    msg.ack_cnt = 5'(i);
    trk_msgs.push_back(msg);
    trk_rsp_q.push_back(msg);
    req_tx_q.push_back(
        mk_req(5'(i + 1), REQ_READ_SHARED, 8'h60 + 8'(i), line_addr_of(700 + i, 4'd1), 1'b0));
  end
  wait_cycles(150);

  check(out_rsp_log.size() == 16, $sformatf("%0d responses", out_rsp_log.size()));
  trk_seen = 0;
  ing_seen = 0;
  run = 0;
  last_src = -1;
  foreach (out_rsp_log[i]) begin
    int src;
    check(out_rsp_log[i].msg.src == HOME_ID, "response source");
    src = (out_rsp_log[i].msg.opcode == RSP_ERR) ? 1 : 0;
    if (src == 0) begin
      msg = trk_msgs[trk_seen];
      msg.src = HOME_ID;
      check(out_rsp_log[i].msg == msg, $sformatf("tracker response %0d", trk_seen));
      trk_seen++;
    end else begin
      check(
          out_rsp_log[i].msg.tgt == 5'(ing_seen + 1) && out_rsp_log[i].msg.txn == 8'h60 + 8'(ing_seen),
          $sformatf("ingress response %0d", ing_seen));
      ing_seen++;
    end
    run = (src == last_src) ? run + 1 : 1;
    last_src = src;
    if (trk_seen < 8 && ing_seen < 8) begin
      check(run <= 2, $sformatf("source %0d sent %0d in a row while the other waited", src, run));
    end
  end
  check(trk_seen == 8 && ing_seen == 8, "responses per source");
  end_test();
endtask

//------------------------------------------------------------------------------------------------
task automatic test_snoop_forward_timing();
  dir_result_t res[$];
  dir_result_t r;

  begin_test("snoop_forward_timing");
  set_out_defaults();
  reset_dut(1'b1, 1'b1);
  wait_cycles(15);

  r = mk_res(12, 5'd9);
  r.fwd = 1'b1;
  r.fwd_opcode = SNP_FWD_SHARED;
  r.fwd_tgt = 5'd6;
  r.grant_state = GS_S;
  res.push_back(r);
  r = mk_res(13, 5'd1);
  r.fwd = 1'b1;
  r.fwd_opcode = SNP_FWD_UNIQUE;
  r.fwd_tgt = 5'd2;
  r.grant_state = GS_E;
  r.ack_cnt = 5'd3;
  res.push_back(r);
  r = mk_res(14, 5'd16);
  r.fwd = 1'b1;
  r.fwd_opcode = SNP_FWD_ONCE;
  r.fwd_tgt = 5'd15;
  r.grant_state = GS_I;
  res.push_back(r);
  drive_res_seq(res);
  wait_cycles(10);

  check(out_snp_log.size() == 3, $sformatf("%0d snoops", out_snp_log.size()));
  for (int i = 0; i < 3 && i < out_snp_log.size(); i++) begin
    snp_msg_t m;
    m = out_snp_log[i].msg;
    check(out_snp_log[i].cyc == res_cyc_log[i] + 1, $sformatf(
          "forward %0d at +%0d", i, out_snp_log[i].cyc - res_cyc_log[i]));
    check(
        m.tgt == res[i].fwd_tgt && m.opcode == res[i].fwd_opcode && m.line_addr == res[i].line_addr &&
          m.home_txn == res[i].trk_id && m.req_agent == res[i].req_agent && m.req_txn == res[i].req_txn &&
          m.state == res[i].grant_state && m.ack_cnt == res[i].ack_cnt,
        $sformatf("forward %0d fields", i));
  end
  check(perf_count[PERF_SNP_FWD] == 3, "forward count");

  // Without a credit the forward waits, and goes the cycle a credit arrives
  clear_logs();
  set_out(CH_SNP, 0, 0);
  reset_dut(1'b1, 1'b1);
  wait_cycles(5);
  drive_res_seq(res[0:0]);
  wait_cycles(10);
  check(out_snp_log.size() == 0, "forward sent without credit");
  out_due[CH_SNP].push_back(0);
  wait_cycles(5);
  check(out_snp_log.size() == 1, "forward after the credit");
  end_test();
endtask

//------------------------------------------------------------------------------------------------
task automatic test_snoop_forwards_first();
  dir_result_t res[$];
  dir_result_t r;
  int fwd_index;
  agent_vec_t inv_seen;
  agent_vec_t invwb_seen;
  int n_other;

  begin_test("snoop_forwards_first");
  set_out_defaults();
  reset_dut(1'b1, 1'b1);
  wait_cycles(15);

  // A fifteen-target invalidation, then a forward on the next cycle
  r = mk_res(20, 5'd0);
  r.inv_vec = 16'hFFFE;
  r.ack_cnt = 5'd15;
  res.push_back(r);
  r = mk_res(21, 5'd3);
  r.fwd = 1'b1;
  r.fwd_opcode = SNP_FWD_UNIQUE;
  r.fwd_tgt = 5'd0;
  res.push_back(r);
  drive_res_seq(res);
  wait_cycles(40);

  check(out_snp_log.size() == 16, $sformatf("%0d snoops", out_snp_log.size()));
  fwd_index = -1;
  inv_seen  = '0;
  foreach (out_snp_log[i]) begin
    snp_msg_t m;
    m = out_snp_log[i].msg;
    if (m.opcode == SNP_FWD_UNIQUE) begin
      fwd_index = i;
      check(out_snp_log[i].cyc == res_cyc_log[1] + 1, "forward not the cycle after its result");
    end else begin
      check(
          m.opcode == SNP_INV && m.home_txn == 20 && m.req_agent == 0 && m.req_txn == res[0].req_txn &&
            m.line_addr == res[0].line_addr,
          $sformatf("invalidation %0d fields", i));
      check(!inv_seen[m.tgt[3:0]], "duplicate invalidation");
      inv_seen[m.tgt[3:0]] = 1'b1;
    end
  end
  check(fwd_index == 0, $sformatf("forward went out as snoop %0d", fwd_index));
  check(inv_seen == 16'hFFFE, $sformatf("invalidated %h", inv_seen));

  // Credits held back while an expansion and then a forward queue up
  clear_logs();
  set_out(CH_SNP, 0, 0);
  reset_dut(1'b1, 1'b1);
  wait_cycles(5);
  res.delete();
  r = mk_res(22, 5'd5);
  r.inv_vec = 16'h0002;
  r.invwb_vec = 16'h0090;
  res.push_back(r);
  drive_res_seq(res);
  wait_cycles(3);
  res.delete();
  r = mk_res(23, 5'd6);
  r.fwd = 1'b1;
  r.fwd_opcode = SNP_FWD_SHARED;
  r.fwd_tgt = 5'd4;
  res.push_back(r);
  drive_res_seq(res);
  wait_cycles(5);
  for (int i = 0; i < 4; i++) out_due[CH_SNP].push_back(0);
  wait_cycles(20);
  check(out_snp_log.size() == 4, $sformatf("%0d snoops", out_snp_log.size()));
  if (out_snp_log.size() == 4) begin
    check(out_snp_log[0].msg.opcode == SNP_FWD_SHARED && out_snp_log[0].msg.home_txn == 23,
          "queued forward not first");
    inv_seen = '0;
    invwb_seen = '0;
    n_other = 0;
    for (int i = 1; i < 4; i++) begin
      if (out_snp_log[i].msg.opcode == SNP_INV) inv_seen[out_snp_log[i].msg.tgt[3:0]] = 1'b1;
      else if (out_snp_log[i].msg.opcode == SNP_INV_WB)
        invwb_seen[out_snp_log[i].msg.tgt[3:0]] = 1'b1;
      else n_other++;
    end
    check(inv_seen == 16'h0002 && invwb_seen == 16'h0090 && n_other == 0, "Inv and InvWb targets");
  end
  check(perf_count[PERF_SNP_FWD] == 1 && perf_count[PERF_SNP_INV] == 3, "snoop event counts");
  end_test();
endtask

//------------------------------------------------------------------------------------------------
function automatic rsp_msg_t mk_snp_resp(agent_id_t src, trk_id_t entry);
  rsp_msg_t msg;
  msg = '0;
  msg.src = src;
  msg.tgt = HOME_ID;
  msg.opcode = RSP_SNP_RESP;
  msg.txn = 8'(entry);
  msg.state = GS_I;
  return msg;
endfunction

function automatic dat_msg_t mk_snp_data(agent_id_t src, trk_id_t entry, logic beat);
  dat_msg_t msg;
  msg = '0;
  msg.src = src;
  msg.tgt = HOME_ID;
  msg.opcode = DAT_SNP_RESP_DATA;
  msg.txn = 8'(entry);
  msg.beat = beat;
  msg.be = '1;
  msg.data = {8{32'(entry) ^ 32'(beat)}};
  return msg;
endfunction

task automatic test_snoop_invwb_responses();
  dir_result_t r;
  dir_result_t res  [$];
  agent_vec_t  seen;

  begin_test("snoop_invwb_responses");
  set_out_defaults();
  reset_dut(1'b1, 1'b1);
  wait_cycles(15);

  r = mk_res(30, 5'd1);
  r.invwb_vec = 16'h0224;  // agents 2, 5 and 9
  res.push_back(r);
  drive_res_seq(res);
  wait_cycles(10);
  seen = '0;
  foreach (out_snp_log[i]) begin
    check(out_snp_log[i].msg.opcode == SNP_INV_WB && out_snp_log[i].msg.home_txn == 30,
          "InvWb fields");
    seen[out_snp_log[i].msg.tgt[3:0]] = 1'b1;
  end
  check(seen == 16'h0224 && out_snp_log.size() == 3, "InvWb targets");

  rsp_tx_q.push_back(mk_snp_resp(5'd2, 30));
  wait_cycles(6);
  check(snp_err_log.size() == 0 && done_log.size() == 0, "first response");

  // Duplicate from 2 cannot stand in for 9
  rsp_tx_q.push_back(mk_snp_resp(5'd2, 30));
  wait_cycles(6);
  check(count_err(snp_err_log, ERR_PROTO) == 1 && snp_err_log[0].err.agent == 5'd2,
        "duplicate response");
  check(snp_err_log.size() == 1 && snp_err_log[0].err.line_addr == line_addr_t'(32'h1234_0000 + 30),
        "duplicate response logged with the line of its entry");

  dat_tx_q.push_back(mk_snp_data(5'd5, 30, 1'b0));
  dat_tx_q.push_back(mk_snp_data(5'd5, 30, 1'b1));
  wait_cycles(8);
  check(
      buf_wr_log.size() == 2 && buf_wr_log[0].wr.slot == 30 && buf_wr_log[1].wr.slot == 30 &&
        buf_wr_log[0].wr.be == '1,
      "snoop data written");
  check(ing_err_log.size() == 0, "snoop data refused");

  // Clean response after data
  rsp_tx_q.push_back(mk_snp_resp(5'd5, 30));
  wait_cycles(6);
  check(count_err(snp_err_log, ERR_PROTO) == 2, "clean response after data");

  wait_cycles(20);
  check(done_log.size() == 0, "done while agent 9 still owes a response");

  rsp_tx_q.push_back(mk_snp_resp(5'd9, 30));
  wait_cycles(8);
  check(done_log.size() == 1 && done_log[0].done.trk_id == 30 && done_log[0].done.dirty,
        "done with dirty data");

  rsp_tx_q.push_back(mk_snp_resp(5'd9, 30));
  wait_cycles(8);
  check(done_log.size() == 1, "second done");
  check(count_err(snp_err_log, ERR_PROTO) == 3, "response after done");
  end_test();
endtask

task automatic test_snoop_forward_responses();
  dir_result_t r;
  dir_result_t res[$];

  begin_test("snoop_forward_responses");
  set_out_defaults();
  reset_dut(1'b1, 1'b1);
  wait_cycles(15);

  r = mk_res(31, 5'd2);
  r.fwd = 1'b1;
  r.fwd_opcode = SNP_FWD_UNIQUE;
  r.fwd_tgt = 5'd4;
  res.push_back(r);
  r = mk_res(35, 5'd17);
  r.fwd = 1'b1;
  r.fwd_opcode = SNP_FWD_ONCE;
  r.fwd_tgt = 5'd6;
  res.push_back(r);
  r = mk_res(36, 5'd3);
  r.fwd = 1'b1;
  r.fwd_opcode = SNP_FWD_SHARED;
  r.fwd_tgt = 5'd8;
  res.push_back(r);
  drive_res_seq(res);
  wait_cycles(10);
  check(out_snp_log.size() == 3, "forwards");

  rsp_tx_q.push_back(mk_snp_resp(5'd7, 31));
  rsp_tx_q.push_back(mk_snp_resp(5'd4, 32));
  rsp_tx_q.push_back(mk_snp_resp(5'd16, 31));
  wait_cycles(10);
  check(count_err(snp_err_log, ERR_PROTO) == 3,
        "responses from the wrong agent or for the wrong entry");

  // FwdUnique owner may not send data to the home
  dat_tx_q.push_back(mk_snp_data(5'd4, 31, 1'b0));
  wait_cycles(8);
  check(buf_wr_log.size() == 0 && count_err(ing_err_log, ERR_PROTO) == 1,
        "data on FwdUnique refused");

  rsp_tx_q.push_back(mk_snp_resp(5'd4, 31));
  rsp_tx_q.push_back(mk_snp_resp(5'd6, 35));
  wait_cycles(10);
  check(done_log.size() == 2, $sformatf("%0d dones", done_log.size()));
  if (done_log.size() == 2) begin
    check(done_log[0].done.trk_id == 31 && !done_log[0].done.dirty, "FwdUnique done");
    check(done_log[1].done.trk_id == 35 && !done_log[1].done.dirty, "FwdOnce done");
  end

  // Entry 36 never hears from agent 8
  wait_cycles(40);
  check(done_log.size() == 2, "done for a missing response");
  end_test();
endtask

task automatic test_snoop_data_beats();
  dir_result_t r;
  dir_result_t res[$];

  begin_test("snoop_data_beats");
  set_out_defaults();
  reset_dut(1'b1, 1'b1);
  wait_cycles(15);

  r = mk_res(33, 5'd0);
  r.fwd = 1'b1;
  r.fwd_opcode = SNP_FWD_SHARED;
  r.fwd_tgt = 5'd3;
  res.push_back(r);
  r = mk_res(34, 5'd1);
  r.fwd = 1'b1;
  r.fwd_opcode = SNP_FWD_SHARED;
  r.fwd_tgt = 5'd8;
  res.push_back(r);
  r = mk_res(37, 5'd2);
  r.invwb_vec = 16'h0006;
  res.push_back(r);
  drive_res_seq(res);
  wait_cycles(10);

  // Beats out of order
  dat_tx_q.push_back(mk_snp_data(5'd3, 33, 1'b1));
  wait_cycles(6);
  check(done_log.size() == 0, "done after one beat");
  dat_tx_q.push_back(mk_snp_data(5'd3, 33, 1'b0));
  wait_cycles(6);
  check(done_log.size() == 1 && done_log[0].done.trk_id == 33 && done_log[0].done.dirty,
        "reordered beats");

  // A repeated beat 0 does not count as beat 1, and the ingress drops it unwritten
  clear_logs();
  dat_tx_q.push_back(mk_snp_data(5'd8, 34, 1'b0));
  dat_tx_q.push_back(mk_snp_data(5'd8, 34, 1'b0));
  wait_cycles(20);
  check(done_log.size() == 0, "done on a repeated beat");
  check(count_err(ing_err_log, ERR_PROTO) == 1 && snp_err_log.size() == 0,
        "repeated beat not flagged by the ingress");
  check(buf_wr_log.size() == 1, $sformatf("%0d buffer writes for a beat and its repeat",
                                          buf_wr_log.size()));
  dat_tx_q.push_back(mk_snp_data(5'd8, 34, 1'b1));
  wait_cycles(6);
  check(done_log.size() == 1 && done_log[0].done.trk_id == 34 && done_log[0].done.dirty,
        "beat 1 completes");

  // Only one target of an entry may send data
  clear_logs();
  dat_tx_q.push_back(mk_snp_data(5'd1, 37, 1'b0));
  wait_cycles(4);
  dat_tx_q.push_back(mk_snp_data(5'd2, 37, 1'b0));
  wait_cycles(6);
  check(buf_wr_log.size() == 1 && count_err(ing_err_log, ERR_PROTO) == 1,
        "second data source refused");
  dat_tx_q.push_back(mk_snp_data(5'd1, 37, 1'b1));
  rsp_tx_q.push_back(mk_snp_resp(5'd2, 37));
  wait_cycles(10);
  check(done_log.size() == 1 && done_log[0].done.trk_id == 37 && done_log[0].done.dirty,
        "InvWb with data");
  end_test();
endtask

task automatic test_snoop_same_cycle_dones();
  dir_result_t r;
  dir_result_t res[$];
  bit seen40;
  bit seen41;

  begin_test("snoop_same_cycle_dones");
  set_out_defaults();
  reset_dut(1'b1, 1'b1);
  wait_cycles(15);

  r = mk_res(40, 5'd0);
  r.invwb_vec = 16'h0008;
  res.push_back(r);
  r = mk_res(41, 5'd0);
  r.invwb_vec = 16'h0010;
  res.push_back(r);
  drive_res_seq(res);
  wait_cycles(10);

  dat_tx_q.push_back(mk_snp_data(5'd4, 41, 1'b0));
  wait_cycles(6);
  rsp_tx_q.push_back(mk_snp_resp(5'd3, 40));
  dat_tx_q.push_back(mk_snp_data(5'd4, 41, 1'b1));
  wait_cycles(10);

  check(
      snp_rsp_log.size() == 1 && dat_done_log.size() == 2 && snp_rsp_log[0].cyc == dat_done_log[1].cyc,
      "response and last beat did not meet in one cycle");
  check(done_log.size() == 2, $sformatf("%0d dones", done_log.size()));
  if (done_log.size() == 2) begin
    check(done_log[0].cyc != done_log[1].cyc, "two dones in one cycle");
    seen40 = 1'b0;
    seen41 = 1'b0;
    foreach (done_log[i]) begin
      if (done_log[i].done.trk_id == 40) seen40 = !done_log[i].done.dirty;
      if (done_log[i].done.trk_id == 41) seen41 = done_log[i].done.dirty;
    end
    check(seen40 && seen41, "done entries and dirty flags");
  end
  check(snp_err_log.size() == 0 && ing_err_log.size() == 0, "errors");
  end_test();
endtask

// A bad response and a bad data beat in one cycle are two errors from two sources
task automatic test_snoop_same_cycle_errors();
  dir_result_t r;
  dir_result_t res[$];

  begin_test("snoop_same_cycle_errors");
  set_out_defaults();
  reset_dut(1'b1, 1'b1);
  wait_cycles(15);

  r = mk_res(42, 5'd1);
  r.invwb_vec = 16'h0018;  // agents 3 and 4
  res.push_back(r);
  drive_res_seq(res);
  wait_cycles(10);

  dat_tx_q.push_back(mk_snp_data(5'd3, 42, 1'b0));
  rsp_tx_q.push_back(mk_snp_resp(5'd4, 42));
  wait_cycles(8);
  check(snp_err_log.size() == 0 && done_log.size() == 0, "first answers");

  // a stray response from agent 5 meets agent 3's repeated beat 0: the snoop engine logs the
  // response and the ingress drops and logs the beat
  clear_logs();
  rsp_tx_q.push_back(mk_snp_resp(5'd5, 42));
  dat_tx_q.push_back(mk_snp_data(5'd3, 42, 1'b0));
  wait_cycles(8);
  check(snp_rsp_log.size() == 1 && dat_done_log.size() == 0 && buf_wr_log.size() == 0,
        "stray response and repeated beat: response not seen or beat written");
  check(snp_err_log.size() == 1 && ing_err_log.size() == 1, $sformatf(
        "%0d snoop and %0d ingress error events, expected one each", snp_err_log.size(),
        ing_err_log.size()));
  if (snp_err_log.size() == 1 && ing_err_log.size() == 1) begin
    check(snp_err_log[0].source == 0 && snp_err_log[0].err.hit == (NUM_ERR_CLS'(1) << ERR_PROTO) &&
              snp_err_log[0].err.agent == 5'd5 &&
              snp_err_log[0].err.line_addr == line_addr_t'(32'h1234_0000 + 42),
          "response error: source, class, agent or line");
    check(ing_err_log[0].source == 2 && ing_err_log[0].err.hit == (NUM_ERR_CLS'(1) << ERR_PROTO) &&
              ing_err_log[0].err.agent == 5'd3,
          "data error: source, class or agent");
  end

  // a second clean response from agent 4 meets another repeated beat 0 from agent 3
  clear_logs();
  rsp_tx_q.push_back(mk_snp_resp(5'd4, 42));
  dat_tx_q.push_back(mk_snp_data(5'd3, 42, 1'b0));
  wait_cycles(8);
  check(count_err(snp_err_log, ERR_PROTO) == 1 && count_err(ing_err_log, ERR_PROTO) == 1 &&
            buf_wr_log.size() == 0,
        "duplicate response and repeated beat");
  check(done_log.size() == 0, "done before beat 1");

  // neither error moved the entry: beat 1 still completes it, dirty
  clear_logs();
  dat_tx_q.push_back(mk_snp_data(5'd3, 42, 1'b1));
  wait_cycles(8);
  check(done_log.size() == 1 && done_log[0].done.trk_id == 42 && done_log[0].done.dirty,
        "done after beat 1");
  check(snp_err_log.size() == 0, "error on beat 1");
  end_test();
endtask
