// Top-level tests of error logging, poisoned data from caches and memory, and directory error injection
`include "wf_tb_dispatch.svh"

module wf_tb_ras_tests
  import wf_pkg::*;
  import wf_tb_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  localparam int HOME = int'(HOME_ID);
  localparam int IO0 = IO_AGENT_BASE;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_INJECT = 12'h00C;

  // Port observations
  logic [1:0] comp_poison[int];
  trk_id_t invwb_home_txn[line_addr_t];
  longint stray_rsp_cycle;
  longint dup_dat_cycle;
  int snp_data_beat1_seen;
  int watch_agent;
  int stray_agent;

  initial begin
    stray_rsp_cycle = -1;
    dup_dat_cycle = -1;
    snp_data_beat1_seen = 0;
    watch_agent = -1;
    stray_agent = -1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // poison of each COMP_DATA beat, by requester and transaction
      if (tb_top.home_fab_dat_valid && tb_top.home_fab_dat.opcode == DAT_COMP_DATA) begin
        int key;
        key = rec_key(int'(tb_top.home_fab_dat.tgt), tb_top.home_fab_dat.txn);
        if (tb_top.home_fab_dat.beat == 1'b0 || !comp_poison.exists(key)) comp_poison[key] = 2'b00;
        comp_poison[key][tb_top.home_fab_dat.beat] = tb_top.home_fab_dat.poison;
      end
      if (tb_top.home_fab_snp_valid && tb_top.home_fab_snp.opcode == SNP_INV_WB)
        invwb_home_txn[tb_top.home_fab_snp.line_addr] = tb_top.home_fab_snp.home_txn;

      // arrival at the home of the watched agent's beat 1 and of the stray response
      if (tb_top.fab_home_dat_valid && int'(tb_top.fab_home_dat.src) == watch_agent &&
          tb_top.fab_home_dat.opcode == DAT_SNP_RESP_DATA && tb_top.fab_home_dat.beat == 1'b1) begin
        snp_data_beat1_seen++;
        if (snp_data_beat1_seen == 2) dup_dat_cycle = tb_cycle;
      end
      if (tb_top.fab_home_rsp_valid && int'(tb_top.fab_home_rsp.src) == stray_agent &&
          tb_top.fab_home_rsp.opcode == RSP_SNP_RESP)
        stray_rsp_cycle = tb_cycle;
    end
  end

  // WR_DATA beats of the watched agent as they reach the home
  int repeat_watch = -1;
  longint wr_beat_cycle[$];
  logic wr_beat_index[$];

  always @(posedge clk) begin
    if (rst_n && tb_top.fab_home_dat_valid && int'(tb_top.fab_home_dat.src) == repeat_watch &&
        tb_top.fab_home_dat.opcode == DAT_WR_DATA) begin
      wr_beat_cycle.push_back(tb_cycle);
      wr_beat_index.push_back(tb_top.fab_home_dat.beat);
    end
  end

  // Helpers
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_idle();
    @(posedge clk);
    while (!tb_idle()) @(posedge clk);
  endtask

  task automatic do_req(int agent, req_opcode_e opcode, line_addr_t line_addr, output int idx);
    tb_top.u_tests.do_req(agent, opcode, line_addr, idx);
  endtask

  task automatic make_modified(int agent, line_addr_t line_addr, logic [63:0] value);
    int idx;
    int word;
    do_req(agent, REQ_READ_UNIQUE, line_addr, idx);
    tb_top.u_tests.u_ext.store_word(agent, line_addr, value, word);
  endtask

  task automatic expect_log(err_class_e cls, bit check_addr, line_addr_t line_addr, int agent,
                            int count, bit overflow, string what);
    tb_top.u_tests.u_ext.expect_log(cls, check_addr, line_addr, agent, count, overflow, what);
  endtask

  task automatic expect_count(err_class_e cls, int count, string what);
    tb_top.u_tests.u_ext.expect_count(cls, count, what);
  endtask

  function automatic int invwb_of(line_addr_t line_addr);
    return tb_top.u_tests.u_ext.invwb_of(line_addr);
  endfunction

  // COMP_DATA of a finished request carried exactly these poisoned beats
  function automatic void expect_comp_poison(int idx, logic [1:0] beats, string what);
    int key;
    key = rec_key(req_log[idx].agent, req_log[idx].txn);
    tb_check(comp_poison.exists(key) && comp_poison[key] == beats, $sformatf(
             "%s: COMP_DATA to agent %0d for line %h poisoned on beats %b, expected %b",
             what,
             req_log[idx].agent,
             req_log[idx].line_addr,
             comp_poison.exists(
                 key
             ) ? comp_poison[key] : 2'b00,
             beats
             ));
    comp_poison.delete(key);
  endfunction

  // One beat of a finished request's COMP_DATA, where the other beat is undefined
  function automatic void expect_comp_beat(int idx, int beat, bit poison, string what);
    int key;
    key = rec_key(req_log[idx].agent, req_log[idx].txn);
    tb_check(comp_poison.exists(key) && comp_poison[key][beat] == poison, $sformatf(
             "%s: COMP_DATA beat %0d to agent %0d for line %h poisoned %0d, expected %0d",
             what,
             beat,
             req_log[idx].agent,
             req_log[idx].line_addr,
             comp_poison.exists(
                 key
             ) ? comp_poison[key][beat] : 1'b0,
             poison
             ));
    comp_poison.delete(key);
  endfunction

  // Memory holds the line from a write with exactly these beats poisoned (WUSER)
  function automatic void expect_mem_poison(line_addr_t line_addr, logic [1:0] beats, string what);
    tb_check(tb_top.u_tests.u_ext.aw_lines.exists(line_addr), $sformatf(
             "%s: line %h was never written", what, line_addr));
    tb_check(tb_top.u_mem.poison_store.exists(line_addr
             ) && tb_top.u_mem.poison_store[line_addr] == beats, $sformatf(
             "%s: line %h written with poison %b, expected %b",
             what,
             line_addr,
             tb_top.u_mem.poison_store.exists(
                 line_addr
             ) ? tb_top.u_mem.poison_store[line_addr] : 2'b00,
             beats
             ));
  endfunction

  // A bad snoop response and a bad snoop data beat that reach the home in one cycle are two
  // protocol errors
  task automatic t_proto_same_cycle(output string reason);
    line_addr_t l;
    trk_id_t entry;
    line_data_t line;
    dat_msg_t dup;
    rsp_msg_t stray;
    int guard;
    reason = "";
    l = make_line(460, 1);
    make_modified(1, l, 64'h4646_0000_0000_0001);
    line = golden_read(l);

    // The I/O write's INV_WB finds agent 1 dirty. Its beat 0 is held in the fabric, so the
    // entry keeps waiting for agent 1 after beat 1 is in.
    watch_agent = 1;
    stray_agent = 9;
    snp_data_beat1_seen = 0;
    fab_hold_next[1][CH_DAT] += 300;
    tb_top.u_tests.u_ext.push_io(IO0, REQ_IO_WRITE, l, tb_top.u_tests.u_ext.random_line(), '1);
    guard = 0;
    while (snp_data_beat1_seen == 0 && guard < 200) begin
      @(posedge clk);
      guard++;
    end
    tb_check(snp_data_beat1_seen == 1 && invwb_home_txn.exists(l),
             "same cycle: agent 1's beat 1 did not reach the home first");
    entry = invwb_home_txn.exists(l) ? invwb_home_txn[l] : '0;
    wait_cycles(5);

    // Agent 1 repeats beat 1 and agent 9, which owes the entry nothing, answers it, sent
    // together so that the fixed fabric delay brings both to the home in one cycle
    dup = '0;
    dup.src = 5'd1;
    dup.tgt = HOME_ID;
    dup.opcode = DAT_SNP_RESP_DATA;
    dup.txn = agent_txn_t'(entry);
    dup.beat = 1'b1;
    dup.state = GS_I;
    dup.be = '1;
    dup.data = line[DATA_W+:DATA_W];
    stray = '0;
    stray.src = 5'd9;
    stray.tgt = HOME_ID;
    stray.opcode = RSP_SNP_RESP;
    stray.txn = agent_txn_t'(entry);
    stray.state = GS_I;
    agent_send(1, msg_dat(dat_with_home_txn(dup, entry)));
    agent_send(9, msg_rsp(rsp_with_home_txn(stray, entry)));
    wait_idle();
    tb_top.wait_axi_quiet();
    wait_cycles(10);

    tb_check(dup_dat_cycle >= 0 && dup_dat_cycle == stray_rsp_cycle, $sformatf(
             "same cycle: repeated beat at the home in cycle %0d, stray response in cycle %0d",
             dup_dat_cycle,
             stray_rsp_cycle
             ));
    // the response comes from the lower source, so it is the one logged
    expect_log(ERR_PROTO, 1, l, 9, 2, 1, "response and data beat in one cycle");
    tb_top.u_tests.expect_state(1, l, GS_I, "same cycle: agent 1 after its InvWb");
    watch_agent = -1;
    stray_agent = -1;
  endtask

  // A read error on some beats of a read poisons exactly those beats. In MD each of these reads
  // also supplies its line's state, so the error takes the broadcast flow and the line is read
  // again, clean, after the last answer.
  task automatic t_poison_read_beat(output string reason);
    line_addr_t l[4];
    int idx;
    bit md;
    reason = "";
    md = tb_variant_md != 0;
    for (int k = 0; k < 4; k++) l[k] = make_line(480 + k, 1);

    tb_top.u_mem.rerr_beats[l[0]] = 2'b10;
    if (!md) expect_poison[l[0]] = 1;
    do_req(2, REQ_READ_SHARED, l[0], idx);
    expect_comp_poison(idx, md ? 2'b00 : 2'b10, "read error on beat 1");

    tb_top.u_mem.rerr_beats[l[1]] = 2'b01;
    if (!md) expect_poison[l[1]] = 1;
    do_req(3, REQ_READ_UNIQUE, l[1], idx);
    expect_comp_poison(idx, md ? 2'b00 : 2'b01, "read error on beat 0");

    tb_top.u_mem.rerr_beats[l[2]] = 2'b11;
    if (!md) expect_poison[l[2]] = 1;
    tb_top.u_tests.u_ext.io_req(IO0, REQ_IO_READ, l[2], '0, '0, '0, idx);
    expect_comp_poison(idx, md ? 2'b00 : 2'b11, "I/O read with errors on both beats");
    tb_check(req_log[idx].poison != md, "I/O read with errors on both beats: agent's poison");

    // an atomic on word 1 (beat 0) over a read with a bad beat 1: the old word comes back
    // clean, and the result line goes to memory with beat 1 poisoned only
    tb_top.u_mem.rerr_beats[l[3]] = 2'b10;
    tb_top.u_tests.u_ext.do_atomic(4, l[3], ATM_ADD, 1, 64'd5, '0, idx);
    expect_comp_beat(idx, 0, 1'b0, "atomic beside a bad beat");
    wait_idle();
    tb_top.wait_axi_quiet();
    expect_mem_poison(l[3], md ? 2'b00 : 2'b10, "atomic beside a bad beat");

    // memory itself is clean, so reading the line again is clean
    do_req(5, REQ_READ_SHARED, l[2], idx);
    expect_comp_poison(idx, 2'b00, "second read after a read error");
    wait_cycles(10);
    expect_log(ERR_AXI_RD, 1, l[0], HOME, 4, 1, "read errors on some beats");
    if (md) expect_count(ERR_META, 4, "read errors on reads that supply the state");
  endtask

  // Dirty data answered poisoned to a forward reaches the requester poisoned, and is written
  // back with the same beats poisoned where the forward writes back
  task automatic t_poison_fwd_dirty(output string reason);
    line_addr_t l;
    int idx;
    longint fwd_before;
    reason = "";

    // FWD_SHARED: the requester's FWD_DATA and the write-back both carry beat 1 poisoned, and a
    // later read from memory returns it
    l = make_line(500, 1);
    make_modified(1, l, 64'h5000_0000_0000_0001);
    answer_poison[1][l] = 2'b10;
    expect_poison[l] = 1;
    do_req(2, REQ_READ_SHARED, l, idx);
    tb_top.u_tests.expect_grant(idx, GS_S, 1, 0, "FwdShared with poisoned data");
    tb_check(req_log[idx].poison, "FwdShared with poisoned data: requester's data clean");
    wait_idle();
    tb_top.wait_axi_quiet();
    expect_mem_poison(l, 2'b10, "FwdShared with poisoned data");
    expect_poison[l] = 1;
    do_req(3, REQ_READ_SHARED, l, idx);
    expect_comp_poison(idx, 2'b10, "read after a poisoned write-back");

    // FWD_UNIQUE: the line moves poisoned to the requester and nothing is written
    l = make_line(501, 1);
    make_modified(4, l, 64'h5001_0000_0000_0001);
    answer_poison[4][l] = 2'b01;
    expect_poison[l] = 1;
    do_req(5, REQ_READ_UNIQUE, l, idx);
    tb_top.u_tests.expect_grant(idx, GS_M, 4, 0, "FwdUnique with poisoned data");
    tb_check(req_log[idx].poison, "FwdUnique with poisoned data: requester's data clean");
    wait_idle();
    tb_top.wait_axi_quiet();
    tb_check(!tb_top.u_tests.u_ext.aw_lines.exists(l),
             "FwdUnique with poisoned data: line written");

    // FWD_ONCE: the I/O agent gets the poisoned line and the owner keeps it
    l = make_line(502, 1);
    make_modified(6, l, 64'h5002_0000_0000_0001);
    answer_poison[6][l] = 2'b11;
    expect_poison[l] = 1;
    fwd_before = tb_top.u_fabric.fwd_count;
    tb_top.u_tests.u_ext.io_req(IO0, REQ_IO_READ, l, '0, '0, '0, idx);
    tb_check(tb_top.u_fabric.fwd_count == fwd_before + 1, "FwdOnce with poisoned data: no forward");
    tb_check(req_log[idx].poison, "FwdOnce with poisoned data: I/O agent's data clean");
    tb_top.u_tests.expect_state(6, l, GS_M, "FwdOnce with poisoned data: owner");

    // the atomic takes the old line from the poisoned answer: the word's beat comes back and
    // goes to memory poisoned, the other beat clean
    l = make_line(503, 1);
    make_modified(7, l, 64'h5003_0000_0000_0001);
    answer_poison[7][l] = 2'b01;
    tb_top.u_tests.u_ext.do_atomic(8, l, ATM_ADD, 2, 64'd3, '0, idx);
    expect_comp_beat(idx, 0, 1'b1, "atomic over a poisoned dirty line");
    wait_idle();
    tb_top.wait_axi_quiet();
    expect_mem_poison(l, 2'b01, "atomic over a poisoned dirty line");
    wait_cycles(10);
    tb_top.u_tests.expect_no_errors("poisoned forwards");
  endtask

  // The INV_WB of an eviction answered with poisoned dirty data: the line is written back with
  // the same beats poisoned
  task automatic t_poison_evict_dirty(output string reason);
    line_addr_t l[13];
    logic [1:0] beats[12];
    int victim;
    int found;
    int idx;
    reason = "";
    for (int k = 0; k < 13; k++) l[k] = make_line(520, k + 1);
    for (int k = 0; k < 12; k++) begin
      make_modified(k, l[k], 64'h5200_0000_0000_0000 + 64'(k));
      beats[k] = 2'(k % 3 + 1);
      answer_poison[k][l[k]] = beats[k];
    end
    wait_cycles(20);

    // the set is full: a miss evicts one of the twelve
    do_req(12, REQ_READ_SHARED, l[12], idx);
    wait_idle();
    tb_top.wait_axi_quiet();
    found  = 0;
    victim = -1;
    for (int k = 0; k < 12; k++) begin
      if (invwb_of(l[k]) != 0) begin
        found++;
        victim = k;
      end
    end
    tb_check(found == 1, $sformatf("eviction: %0d lines of the full set got INV_WB", found));
    if (victim < 0) return;
    tb_top.u_tests.expect_state(victim, l[victim], GS_I, "evicted owner");
    expect_mem_poison(l[victim], beats[victim], "eviction of a poisoned dirty line");

    // the evicted line comes back from memory with its poison
    expect_poison[l[victim]] = 1;
    do_req(13, REQ_READ_SHARED, l[victim], idx);
    expect_comp_poison(idx, beats[victim], "read after a poisoned eviction");
    for (int k = 0; k < 12; k++) answer_poison[k].delete(l[k]);
  endtask

  // Holders unknown after a double-bit error: the dirty answer to the broadcast is poisoned,
  // and it reaches both the requester and memory with exactly its poisoned beats
  task automatic t_poison_ue_dirty(output string reason);
    line_addr_t l;
    int idx;
    longint invwb_before;
    reason = "";
    l = make_line(540, 1);
    tb_top.u_tests.u_ext.reg_write(REG_INJECT, 32'h2);
    make_modified(1, l, 64'h5400_0000_0000_0001);
    answer_poison[1][l] = 2'b01;
    expect_poison[l] = 1;
    invwb_before = invwb_of(l);
    do_req(2, REQ_READ_SHARED, l, idx);
    tb_top.u_tests.u_ext.expect_broadcast(l, invwb_before, "poisoned answer to a broadcast");
    tb_check(req_log[idx].data_src == HOME && req_log[idx].poison,
             "poisoned answer to a broadcast: requester not served poisoned by the home");
    expect_comp_poison(idx, 2'b01, "poisoned answer to a broadcast");
    wait_idle();
    tb_top.wait_axi_quiet();
    expect_mem_poison(l, 2'b01, "poisoned answer to a broadcast");
    wait_cycles(10);
    expect_log(ERR_DIR_UE, 1, l, 2, 1, 0, "poisoned answer to a broadcast");
  endtask

  // INJECT.UE puts the error in the entry of the line whose lookup writes the row
  task automatic t_dir_ue_own_line(output string reason);
    line_addr_t a;
    line_addr_t c;
    int idx;
    int before_a;
    int before_c;
    reason = "";
    a = tb_variant_md != 0 ? make_md_line(70, 1) : make_line(560, 1);
    c = tb_variant_md != 0 ? make_md_line(70, 2) : make_line(560, 2);
    make_modified(1, a, 64'hA5A5_0000_0000_0001);
    make_modified(9, c, 64'hC5C5_0000_0000_0001);
    wait_cycles(20);

    // the ReadShared of C writes the row, so C's entry takes the error
    tb_top.u_tests.u_ext.reg_write(REG_INJECT, 32'h2);
    do_req(12, REQ_READ_SHARED, c, idx);
    tb_top.u_tests.expect_grant(idx, GS_S, 9, 0, "lookup that writes the error");
    wait_idle();
    wait_cycles(10);
    expect_count(ERR_DIR_UE, 0, "lookup that writes the error");

    // A's entry is good: the lookup hits, finds the error in the row and is served as usual
    before_a = invwb_of(a);
    do_req(5, REQ_READ_SHARED, a, idx);
    tb_top.u_tests.expect_grant(idx, GS_S, 1, 0, "hit beside the bad entry");
    tb_check(invwb_of(a) == before_a, "hit beside the bad entry: INV_WB sent");
    wait_cycles(10);
    expect_log(ERR_DIR_UE, 1, a, 5, 1, 0, "hit beside the bad entry");

    // C's entry is lost: its next lookup misses in the degraded set and broadcasts
    before_c = invwb_of(c);
    fab_hold_next[15][CH_RSP] += 150;
    do_req(13, REQ_READ_UNIQUE, c, idx);
    tb_top.u_tests.u_ext.expect_broadcast(c, before_c, "line whose entry took the error");
    tb_top.u_tests.expect_grant(idx, GS_E, HOME, 0, "line whose entry took the error");
    wait_idle();
    wait_cycles(10);
    expect_count(ERR_DIR_UE, 1, "injected error found once");
  endtask


  // Test settings; returns 0 for a name this module does not know
  bit owned = 0;

  function automatic bit configure(string name);
    owned = 1;
    case (name)
      "ras_proto_same_cycle": begin
        knob_fab_delay_min = 1;
        knob_fab_delay_max = 1;
      end
      "poison_read_beat", "poison_fwd_dirty": knob_en_atomic = 1;
      "ras_snoop_dup_data", "ras_snoop_err_line", "ras_ingress_line": begin
        knob_fab_delay_min = 1;
        knob_fab_delay_max = 1;
      end
      "ras_wr_data_repeat": begin
        knob_fab_delay_min = 1;
        knob_fab_delay_max = 1;
        knob_fab_reorder = 0;
      end
      "io_ninth_partial", "ras_buf_parity", "ras_evict_count", "ras_log_classes": ;
      "ras_clear_race": begin
        knob_fab_delay_min = 1;
        knob_fab_delay_max = 1;
        knob_fab_reorder = 0;
      end
      "poison_evict_dirty", "poison_ue_dirty", "dir_ue_own_line": ;
      "retry_grant_bad": knob_watchdog = 5000;
      "ras_park_parity": ;
      "ras_io_be_parity", "ras_wq_be_parity": begin
        knob_fab_delay_min = 1;
        knob_fab_delay_max = 1;
        knob_fab_reorder = 0;
      end
      "ras_commit_parity", "ras_dmeta_parity", "ras_wait_parity": ;
      default: owned = 0;
    endcase
    return owned;
  endfunction

  task automatic run(string name, output string reason);
    reason = "";
    case (name)
      "ras_proto_same_cycle": t_proto_same_cycle(reason);
      "poison_read_beat": t_poison_read_beat(reason);
      "poison_fwd_dirty": t_poison_fwd_dirty(reason);
      "poison_evict_dirty": t_poison_evict_dirty(reason);
      "poison_ue_dirty": t_poison_ue_dirty(reason);
      "dir_ue_own_line": t_dir_ue_own_line(reason);
      "ras_snoop_dup_data": t_snoop_dup_data(reason);
      "ras_snoop_err_line": t_snoop_err_line(reason);
      "ras_ingress_line": t_ingress_err_line(reason);
      "ras_wr_data_repeat": t_wr_data_repeat(reason);
      "ras_evict_count": t_evict_count(reason);
      "io_ninth_partial": t_io_ninth_partial(reason);
      "ras_buf_parity": t_buf_parity(reason);
      "ras_log_classes": t_log_classes(reason);
      "ras_clear_race": t_clear_race(reason);
      "retry_grant_bad": t_retry_grant_bad(reason);
      "ras_park_parity": t_park_parity(reason);
      "ras_io_be_parity": t_io_be_parity(reason);
      "ras_wq_be_parity": t_wq_be_parity(reason);
      "ras_commit_parity": t_commit_parity(reason);
      "ras_dmeta_parity": t_dmeta_parity(reason);
      "ras_wait_parity": t_wait_parity(reason);
      default: reason = $sformatf("unknown test %s", name);
    endcase
  endtask

  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;

  // Agent 1 holds the line dirty and an I/O partial write snoops it. Beat 0 of agent 1's answer
  // is held in the fabric, so the entry still waits for agent 1 after beat 1 is in; returns the
  // entry and the dirty line.
  task automatic answer_half_in(line_addr_t l, logic [63:0] value, line_be_t be,
                                output trk_id_t entry, output line_data_t line);
    int guard;
    make_modified(1, l, value);
    line = golden_read(l);
    watch_agent = 1;
    snp_data_beat1_seen = 0;
    fab_hold_next[1][CH_DAT] += 300;
    tb_top.u_tests.u_ext.push_io(IO0, REQ_IO_WRITE_PARTIAL, l, tb_top.u_tests.u_ext.random_line(),
                                 be);
    guard = 0;
    while (snp_data_beat1_seen == 0 && guard < 200) begin
      @(posedge clk);
      guard++;
    end
    tb_check(snp_data_beat1_seen == 1 && invwb_home_txn.exists(l), $sformatf(
             "line %h: agent 1's beat 1 did not reach the home first", l));
    entry = invwb_home_txn.exists(l) ? invwb_home_txn[l] : '0;
    wait_cycles(5);
  endtask

  // A repeated SNP_RESP_DATA beat with other data, sent while its entry still waits for the
  // other beat, is dropped unwritten: the merged line in memory keeps the first beat 1
  task automatic t_snoop_dup_data(output string reason);
    line_addr_t l;
    trk_id_t entry;
    line_data_t line;
    line_data_t stored;
    dat_msg_t dup;
    reason = "";
    l = make_line(580, 3);

    // the I/O write enables bytes of beat 0 only, so beat 1 goes to memory from the snoop data
    answer_half_in(l, 64'h5800_0000_0000_0001, line_be_t'(64'h0000_0000_00F0_0F0F), entry, line);
    dup = '0;
    dup.src = 5'd1;
    dup.tgt = HOME_ID;
    dup.opcode = DAT_SNP_RESP_DATA;
    dup.txn = agent_txn_t'(entry);
    dup.beat = 1'b1;
    dup.state = GS_I;
    dup.be = '1;
    dup.data = ~line[DATA_W+:DATA_W];
    agent_send(1, msg_dat(dat_with_home_txn(dup, entry)));
    wait_idle();
    tb_top.wait_axi_quiet();
    wait_cycles(10);

    // the monitor's model has already judged the write-back against the first beats; memory
    // must hold the tracked value of the line
    tb_check(
        mem_read(l) == golden_read(l), $sformatf(
        "repeated beat: line %h holds %h in memory, expected %h", l, mem_read(l), golden_read(l)));
    stored = mem_read(l);
    tb_check(stored[DATA_W+:DATA_W] == line[DATA_W+:DATA_W],
             "repeated beat: beat 1 in memory is not agent 1's first beat 1");
    expect_log(ERR_PROTO, 1, l, 1, 1, 0, "repeated snoop data beat");
    tb_top.u_tests.expect_state(1, l, GS_I, "repeated beat: agent 1 after its InvWb");
    watch_agent = -1;
  endtask

  // A pulled WR_DATA beat 0 that reaches the home again, with other bytes, 1 to 4 cycles after the
  // first one and before beat 1. The repeat must be dropped and logged, memory must keep the
  // Victim's line and the next reader must get it.
  task automatic t_wr_data_repeat(output string reason);
    line_addr_t l;
    line_data_t line;
    int word;
    int idx;
    string what;
    reason = "";
    for (int after = 1; after <= 4; after++) begin
      what = $sformatf("WR_DATA beat 0 repeated %0d cycles later", after);
      l = make_line(600 + after, 7);
      do_req(1, REQ_READ_UNIQUE, l, idx);
      tb_top.u_tests.u_ext.store_word(1, l, 64'h5900_0000_0000_0000 + 64'(after), word);
      line = golden_read(l);

      tb_top.u_fabric.repeat_data = ~line[DATA_W-1:0];
      tb_top.u_fabric.repeat_after = after;
      tb_top.u_fabric.repeat_agent = 1;
      wr_beat_cycle.delete();
      wr_beat_index.delete();
      repeat_watch = 1;
      push_cmd(1, CMD_EVICT, l, tb_cycle);
      wait_idle();
      tb_top.wait_axi_quiet();
      wait_cycles(10);
      repeat_watch = -1;

      // the stimulus: beat 0, its repeat `after` cycles later, then beat 1
      tb_check(wr_beat_cycle.size() == 3 && wr_beat_index[0] == 1'b0 && wr_beat_index[1] == 1'b0 &&
                   wr_beat_index[2] == 1'b1 && wr_beat_cycle[1] - wr_beat_cycle[0] == after &&
                   wr_beat_cycle[2] > wr_beat_cycle[1],
               $sformatf("%s: the home saw %0d WR_DATA beats, not beat 0, its repeat and beat 1",
                         what, wr_beat_cycle.size()));
      if (wr_beat_cycle.size() == 3)
        $display(
            "MEASURE ras_wr_data_repeat line %h: beat 0 at cycle %0d, repeat at %0d, beat 1 at %0d",
            l,
            wr_beat_cycle[0],
            wr_beat_cycle[1],
            wr_beat_cycle[2]
        );

      expect_log(ERR_PROTO, 1, l, 1, after, 0, what);
      tb_check(mem_read(l) == line, $sformatf(
               "%s: line %h holds %h in memory, the Victim wrote %h", what, l, mem_read(l), line));
      tb_top.u_tests.u_ext.reg_write(REG_IRQ_STATUS, 32'h2);

      do_req(2, REQ_READ_SHARED, l, idx);
      tb_top.u_tests.expect_grant(idx, GS_E, HOME, 0, what);
      tb_check(agent_data[2].exists(l) && agent_data[2][l] == line, $sformatf(
               "%s: the next reader of line %h got %h, the Victim wrote %h",
               what,
               l,
               agent_data[2].exists(
                   l
               ) ? agent_data[2][l] : '0,
               line
               ));
    end
  endtask

  // Protocol errors that the snoop engine finds carry the line of their entry, here SNP_RESPs
  // from agents the entry does not wait for
  task automatic t_snoop_err_line(output string reason);
    line_addr_t l;
    trk_id_t entry;
    line_data_t line;
    rsp_msg_t stray;
    reason = "";
    l = make_line(581, 3);
    answer_half_in(l, 64'h5810_0000_0000_0001, line_be_t'(64'hFF00_0000_0000_00FF), entry, line);

    stray = '0;
    stray.src = 5'd9;
    stray.tgt = HOME_ID;
    stray.opcode = RSP_SNP_RESP;
    stray.txn = agent_txn_t'(entry);
    stray.state = GS_I;
    agent_send(9, msg_rsp(rsp_with_home_txn(stray, entry)));
    wait_cycles(20);
    expect_log(ERR_PROTO, 1, l, 9, 1, 0, "SNP_RESP from an agent not snooped");

    stray.src = 5'd10;
    agent_send(10, msg_rsp(rsp_with_home_txn(stray, entry)));
    wait_idle();
    tb_top.wait_axi_quiet();
    wait_cycles(10);
    expect_log(ERR_PROTO, 1, l, 9, 2, 1, "second SNP_RESP from an agent not snooped");
    tb_check(mem_read(l) == golden_read(l), $sformatf(
             "snoop errors: line %h holds %h in memory, expected %h", l, mem_read(l), golden_read(l)
             ));

    // a new log after a clear holds the line of the second error's entry
    tb_top.u_tests.u_ext.reg_write(REG_IRQ_STATUS, 32'h2);
    l = make_line(582, 3);
    answer_half_in(l, 64'h5820_0000_0000_0001, line_be_t'(64'h0000_0000_0000_00FF), entry, line);
    stray.src = 5'd11;
    agent_send(11, msg_rsp(rsp_with_home_txn(stray, entry)));
    wait_idle();
    tb_top.wait_axi_quiet();
    wait_cycles(10);
    expect_log(ERR_PROTO, 1, l, 11, 3, 0, "SNP_RESP from an agent not snooped, after a clear");
    watch_agent = -1;
  endtask

  // Protocol errors that the ingress finds carry the line of the request, or of the tracker entry
  // that a response or data beat names, and line 0 when the transaction names no entry
  task automatic t_ingress_err_line(output string reason);
    line_addr_t l;
    trk_id_t entry;
    line_data_t line;
    rsp_msg_t stray;
    dat_msg_t beat;
    int idx;
    reason = "";

    // a request with an opcode its source may not send
    l = make_line(583, 3);
    do_req(IO0 + 1, REQ_READ_UNIQUE, l, idx);
    wait_cycles(10);
    expect_log(ERR_PROTO, 1, l, IO0 + 1, 1, 0, "refused request");
    tb_top.u_tests.u_ext.reg_write(REG_IRQ_STATUS, 32'h2);

    // a response with an opcode no agent sends to the home, for an entry in use
    l = make_line(584, 3);
    answer_half_in(l, 64'h5840_0000_0000_0001, line_be_t'(64'h0000_0000_0000_FF00), entry, line);
    stray = '0;
    stray.src = 5'd9;
    stray.tgt = HOME_ID;
    stray.opcode = RSP_INV_ACK;
    stray.txn = agent_txn_t'(entry);
    agent_send(9, msg_rsp(rsp_with_home_txn(stray, entry)));
    wait_cycles(20);
    expect_log(ERR_PROTO, 1, l, 9, 2, 0, "response with a refused opcode");
    tb_top.u_tests.u_ext.reg_write(REG_IRQ_STATUS, 32'h2);

    // both beats of write data from an agent the entry does not pull from, each dropped and
    // logged
    beat = '0;
    beat.src = 5'd10;
    beat.tgt = HOME_ID;
    beat.opcode = DAT_WR_DATA;
    beat.txn = agent_txn_t'(entry);
    beat.be = '1;
    for (int k = 0; k < 2; k++) begin
      beat.beat = 1'(k);
      beat.data = ~line[k*DATA_W+:DATA_W];
      agent_send(10, msg_dat(dat_with_home_txn(beat, entry)));
    end
    wait_cycles(20);
    expect_log(ERR_PROTO, 1, l, 10, 4, 1, "data beats from another agent");
    tb_top.u_tests.u_ext.reg_write(REG_IRQ_STATUS, 32'h2);

    // a transaction beyond the tracker's entries has no line
    stray.src = 5'd11;
    stray.opcode = RSP_COMP_ACK;
    stray.txn = agent_txn_t'(entry) | agent_txn_t'(TRK_ENTRIES);
    agent_send(11, msg_rsp(rsp_with_home_txn(stray, entry)));
    wait_idle();
    tb_top.wait_axi_quiet();
    wait_cycles(10);
    expect_log(ERR_PROTO, 1, '0, 11, 5, 0, "response beyond the entries");
    tb_check(mem_read(l) == golden_read(l), $sformatf(
             "ingress errors: line %h holds %h in memory, expected %h", l, mem_read(l), golden_read(l)
             ));
    watch_agent = -1;
  endtask

  // EVT_COUNT(EVICT) against the evictions that the reference model starts, for misses in a full
  // SF set one at a time. In MD it counts the misses that replace a dirty directory-cache entry,
  // each seen as a metadata-only write, and not the write of a line that a Victim leaves in I.
  task automatic t_evict_count_md();
    logic [31:0] count_before;
    logic [31:0] count_after;
    longint meta_before;
    int idx;
    line_addr_t l;
    for (int k = 0; k < MD_WAYS; k++)
      do_req(k % NUM_CACHE_AGENTS, REQ_READ_UNIQUE, make_md_line(92, k), idx);
    wait_idle();
    tb_top.u_tests.u_ext.read_event_count(PERF_EVICT, count_before);
    meta_before = tb_top.u_tests.u_md.aw_meta_total;
    for (int k = 0; k < 3; k++) begin
      do_req((MD_WAYS + k) % NUM_CACHE_AGENTS, REQ_READ_SHARED, make_md_line(92, MD_WAYS + k), idx);
      wait_idle();
    end
    tb_top.wait_axi_quiet();
    wait_cycles(10);
    tb_top.u_tests.u_ext.read_event_count(PERF_EVICT, count_after);
    tb_check(tb_top.u_tests.u_md.aw_meta_total - meta_before == 3, $sformatf(
             "evict count: %0d metadata writes for 3 misses in a set of dirty entries",
             tb_top.u_tests.u_md.aw_meta_total - meta_before));
    tb_check(count_after - count_before == 3, $sformatf(
             "evict count: EVT_COUNT(EVICT) went up by %0d for 3 dirty entries replaced",
             count_after - count_before));

    // the owner's Victim leaves the newest line in I, which is written back but not counted
    l = make_md_line(92, MD_WAYS + 2);
    meta_before = tb_top.u_tests.u_md.aw_meta_total;
    push_cmd((MD_WAYS + 2) % NUM_CACHE_AGENTS, CMD_EVICT, l, tb_cycle);
    wait_idle();
    tb_top.wait_axi_quiet();
    wait_cycles(10);
    tb_top.u_tests.u_ext.read_event_count(PERF_EVICT, count_before);
    tb_check(tb_top.u_tests.u_md.aw_meta_total - meta_before == 1, $sformatf(
             "evict count: %0d metadata writes after a Victim left its line in I, expected 1",
             tb_top.u_tests.u_md.aw_meta_total - meta_before));
    tb_check(count_before == count_after, $sformatf(
             "evict count: EVT_COUNT(EVICT) went up by %0d for a Victim's own write",
             count_before - count_after));
  endtask

  task automatic t_evict_count(output string reason);
    logic [31:0] count_before;
    logic [31:0] count_after;
    int model_before;
    int idx;
    reason = "";
    if (tb_variant_md != 0) begin
      t_evict_count_md();
      return;
    end
    for (int w = 0; w < SF_WAYS; w++)
      do_req(w % NUM_CACHE_AGENTS, REQ_READ_UNIQUE, make_line(592, 1 + w), idx);
    wait_idle();
    tb_top.u_tests.u_ext.read_event_count(PERF_EVICT, count_before);
    model_before = tb_top.u_mon.model.evictions_started;
    for (int k = 0; k < 3; k++) begin
      do_req((SF_WAYS + k) % NUM_CACHE_AGENTS, REQ_READ_SHARED, make_line(592, 1 + SF_WAYS + k), idx);
      wait_idle();
    end
    tb_top.wait_axi_quiet();
    wait_cycles(10);
    tb_top.u_tests.u_ext.read_event_count(PERF_EVICT, count_after);
    tb_check(tb_top.u_mon.model.evictions_started - model_before == 3, $sformatf(
             "evict count: the model started %0d evictions for 3 misses in a full set",
             tb_top.u_mon.model.evictions_started - model_before));
    tb_check(count_after - count_before == 32'(tb_top.u_mon.model.evictions_started - model_before),
             $sformatf("evict count: EVT_COUNT(EVICT) went up by %0d, the model started %0d",
                       count_after - count_before,
                       tb_top.u_mon.model.evictions_started - model_before));
  endtask

  // A partial I/O write beyond the agent's limit of eight is logged and served without order,
  // and memory is written with its own byte enables, or whole when a holder had the line dirty
  task automatic t_io_ninth_partial(output string reason);
    line_addr_t l[3];
    io_seq_t next;
    int idx;
    reason = "";
    for (int k = 0; k < 3; k++) l[k] = make_line(584 + k, 3);
    make_modified(2, l[1], 64'h5850_0000_0000_0001);
    wait_idle();

    // the agent numbers the write eight past its oldest write without COMP, then goes on from
    // where it was
    for (int k = 0; k < 2; k++) begin
      next = tb_top.g_io[0].u_agent.next_seq[knob_slice];
      tb_top.g_io[0].u_agent.next_seq[knob_slice] = next + io_seq_t'(IO_MAX_OUTSTANDING);
      tb_top.u_tests.u_ext.io_req(IO0, REQ_IO_WRITE_PARTIAL, l[k],
                                  tb_top.u_tests.u_ext.random_line(),
                                  line_be_t'(64'h00F0_0000_FF00_0F01) << k, '0, idx);
      tb_top.g_io[0].u_agent.next_seq[knob_slice] = next;
      wait_idle();
      tb_top.wait_axi_quiet();
    end

    // a write in turn afterwards is ordered
    tb_top.u_tests.u_ext.io_req(IO0, REQ_IO_WRITE_PARTIAL, l[2], tb_top.u_tests.u_ext.random_line(),
                                line_be_t'(64'h0102_0408_1020_4080), '0, idx);
    wait_idle();
    tb_top.wait_axi_quiet();
    wait_cycles(10);
    for (int k = 0; k < 3; k++)
      tb_check(mem_read(l[k]) == golden_read(l[k]), $sformatf(
               "partial write %0d: line %h holds %h in memory, expected %h",
               k,
               l[k],
               mem_read(
                   l[k]
               ),
               golden_read(
                   l[k]
               )
               ));
    expect_log(ERR_PROTO, 1, l[0], IO0, 2, 1, "partial writes beyond the limit of eight");
  endtask

  // Home transaction of each COMP_DATA, by requester and transaction
  trk_id_t comp_home_txn[int];

  always @(posedge clk) begin
    if (rst_n && tb_top.home_fab_dat_valid && tb_top.home_fab_dat.opcode == DAT_COMP_DATA)
      comp_home_txn[rec_key(
        int'(tb_top.home_fab_dat.tgt), tb_top.home_fab_dat.txn
      )] = tb_top.home_fab_dat.home_txn;
  end

  // INJECT.BUF spoils the parity of the next data buffer write: the read of that beat for
  // COMP_DATA is poisoned and logged as ERR_BUF_PAR with {slot, beat} in the line field, the
  // slot being the request's home transaction, and only that class's enable raises the interrupt
  task automatic t_buf_parity(output string reason);
    line_addr_t l;
    int idx;
    int key;
    int beat;
    trk_id_t slot;
    reason = "";
    l = make_line(590, 3);
    tb_top.u_tests.u_ext.reg_write(REG_INJECT, 32'h4);
    expect_poison[l] = 1;
    tb_top.u_mon.model.buf_parity_lines[l] = 1;
    do_req(2, REQ_READ_SHARED, l, idx);
    wait_idle();
    wait_cycles(10);
    key = rec_key(req_log[idx].agent, req_log[idx].txn);
    tb_check(comp_poison.exists(key) && $countones(comp_poison[key]) == 1, $sformatf(
             "buffer parity: COMP_DATA poisoned on beats %b, expected one beat",
             comp_poison.exists(
                 key
             ) ? comp_poison[key] : 2'b00
             ));
    beat = (comp_poison.exists(key) && comp_poison[key][1]) ? 1 : 0;
    slot = comp_home_txn.exists(key) ? comp_home_txn[key] : '0;
    expect_log(ERR_BUF_PAR, 1, line_addr_t'({slot, 1'(beat)}), HOME, 1, 0, "buffer parity");

    // the interrupt follows this class's enable only
    tb_top.u_tests.u_ext.reg_write(REG_IRQ_ENABLE, 32'hBF);
    wait_cycles(2);
    tb_check(!tb_top.home_irq, "buffer parity: interrupt with every other class enabled");
    tb_top.u_tests.u_ext.reg_write(REG_IRQ_ENABLE, 32'h40);
    wait_cycles(2);
    tb_check(tb_top.home_irq, "buffer parity: no interrupt with ERR_BUF_PAR enabled");
    tb_top.u_tests.u_ext.reg_write(REG_IRQ_STATUS, 32'h40);
    wait_cycles(2);
    tb_check(!tb_top.home_irq, "buffer parity: interrupt after the log was cleared");
    tb_top.u_tests.u_ext.reg_write(REG_IRQ_ENABLE, 32'h0);

    // the injection was used up: the next line read through the buffer is clean
    do_req(3, REQ_READ_SHARED, make_line(591, 3), idx);
    expect_comp_poison(idx, 2'b00, "read after a buffer parity error");
    wait_cycles(10);
    expect_count(ERR_BUF_PAR, 1, "buffer parity");
  endtask

  // Per class logs

  // One error of class cls, the k-th of its test, numbered from 0. Returns the line and agent the
  // log must hold for it; check_addr is 0 where the log's line is not defined.
  task automatic make_error(err_class_e cls, int k, output line_addr_t logged_line,
                            output int logged_agent, output bit check_addr);
    line_addr_t l;
    int idx;
    int word;
    int key;
    rsp_msg_t stray;
    bit md;
    md = tb_variant_md != 0;
    check_addr = 1;
    logged_agent = HOME;
    case (cls)
      ERR_SLICE: begin
        l = make_line(600 + k, 1, (knob_slice + 1 + k) % 16);
        do_req(4 + k, REQ_READ_SHARED, l, idx);
        logged_agent = 4 + k;
      end
      ERR_PROTO: begin
        // a COMP_ACK for an idle entry, whose line is not defined
        stray = '0;
        stray.src = agent_id_t'(9 + k);
        stray.tgt = HOME_ID;
        stray.opcode = RSP_COMP_ACK;
        stray.txn = agent_txn_t'(20 + k);
        stray.home_txn = trk_id_t'(20 + k);
        agent_send(9 + k, msg_rsp(stray));
        wait_cycles(20);
        l = '0;
        logged_agent = 9 + k;
        check_addr = 0;
      end
      ERR_DIR_CE: begin
        l = md ? make_md_line(110 + 7 * k, 1) : make_line(610 + 7 * k, 1);
        tb_top.u_tests.u_ext.reg_write(REG_INJECT, 32'h1);
        do_req(1, REQ_READ_UNIQUE, l, idx);
        do_req(2 + k, REQ_READ_SHARED, l, idx);
        logged_agent = 2 + k;
      end
      ERR_DIR_UE: begin
        l = md ? make_md_line(140 + 7 * k, 1) : make_line(640 + 7 * k, 1);
        tb_top.u_tests.u_ext.reg_write(REG_INJECT, 32'h2);
        do_req(1, REQ_READ_UNIQUE, l, idx);
        tb_top.u_tests.store_now(1, l);
        do_req(5 + k, REQ_READ_SHARED, l, idx);
        logged_agent = 5 + k;
      end
      ERR_AXI_RD: begin
        l = md ? make_md_line(200 + 3 * k, 1) : make_line(670 + k, 1);
        tb_top.u_mem.rerr_lines[l] = 1;
        if (!md) expect_poison[l] = 1;
        do_req(3 + k, REQ_READ_SHARED, l, idx);
      end
      ERR_AXI_WR: begin
        // the write-back of a dirty line after a FwdShared
        l = md ? make_md_line(210 + 3 * k, 1) : make_line(680 + k, 1);
        make_modified(6, l, 64'h6800_0000_0000_0000 + 64'(k));
        tb_top.u_mem.berr_lines[l] = 1;
        do_req(7 + k, REQ_READ_SHARED, l, idx);
      end
      ERR_BUF_PAR: begin
        // the log holds {slot, beat} of the bad COMP_DATA beat, the slot being the request's
        // home transaction
        l = md ? make_md_line(220 + 3 * k, 1) : make_line(690 + k, 3);
        tb_top.u_tests.u_ext.reg_write(REG_INJECT, 32'h4);
        expect_poison[l] = 1;
        tb_top.u_mon.model.buf_parity_lines[l] = 1;
        do_req(2 + k, REQ_READ_SHARED, l, idx);
        wait_idle();
        key = rec_key(req_log[idx].agent, req_log[idx].txn);
        tb_check(comp_poison.exists(key) && $countones(comp_poison[key]) == 1, $sformatf(
                 "buffer parity %0d: COMP_DATA poisoned on beats %b, expected one beat", k,
                 comp_poison.exists(key) ? comp_poison[key] : 2'b00));
        l = line_addr_t'({comp_home_txn.exists(key) ? comp_home_txn[key] : trk_id_t'(0),
                          1'(comp_poison.exists(key) && comp_poison[key][1])});
        comp_poison.delete(key);
      end
      ERR_META: begin
        l = make_md_line(170 + 7 * k, 0);
        tb_top.u_mon.model.meta_armed = 1'b1;
        tb_top.u_tests.u_ext.reg_write(REG_INJECT, 32'h8);
        do_req(8 + k, REQ_READ_SHARED, l, idx);
        logged_agent = 8 + k;
      end
      default: l = '0;
    endcase
    wait_idle();
    tb_top.wait_axi_quiet();
    wait_cycles(10);
    logged_line = l;
  endtask

  task automatic expect_irq(bit level, string what);
    wait_cycles(2);
    tb_check(tb_top.home_irq == level, $sformatf("%s: home_irq %0d, expected %0d", what,
                                                 tb_top.home_irq, level));
  endtask

  // Each class on its own: the first error's capture, the overflow and count of a second and
  // third, the interrupt under that class's enable alone, and the clear
  task automatic t_log_classes(output string reason);
    line_addr_t first_line;
    line_addr_t l;
    int first_agent;
    int agent;
    bit check_addr;
    bit dummy;
    int classes;
    logic [31:0] bit_c;
    logic [31:0] data;
    string what;
    err_class_e cls;
    reason = "";
    classes = (tb_variant_md != 0) ? NUM_ERR_CLS : int'(ERR_META);
    tb_top.u_tests.u_ext.reg_write(REG_IRQ_ENABLE, 32'h0);

    for (int c = 0; c < classes; c++) begin
      cls = err_class_e'(c);
      what = $sformatf("class %s", cls.name());
      bit_c = 32'h1 << c;

      // start from clear logs and counts
      tb_top.u_tests.u_ext.reg_write(REG_IRQ_STATUS, 32'hFF);
      for (int other = 0; other < NUM_ERR_CLS; other++)
        tb_top.u_tests.u_ext.reg_write(tb_top.u_tests.u_ext.reg_err(other, 3), 32'h0);
      expect_irq(0, {what, " before its first error"});

      // first error
      make_error(err_class_e'(c), 0, first_line, first_agent, check_addr);
      expect_log(err_class_e'(c), check_addr, first_line, first_agent, 1, 0,
                 {what, " first error"});
      expect_irq(0, {what, " first error with no enable set"});

      // W1C of every other bit leaves this log (and drops logs of classes the same event names)
      tb_top.u_tests.u_ext.reg_write(REG_IRQ_STATUS, 32'hFF & ~bit_c);
      tb_top.u_tests.u_ext.expect_reg(REG_IRQ_STATUS, bit_c, 32'hFF,
                                      {what, " IRQ_STATUS after clearing the others"});

      // interrupt under this class's enable only
      tb_top.u_tests.u_ext.reg_write(REG_IRQ_ENABLE, 32'hFF & ~bit_c);
      expect_irq(0, {what, " with every other class enabled"});
      tb_top.u_tests.u_ext.reg_write(REG_IRQ_ENABLE, bit_c);
      expect_irq(1, {what, " with its own enable"});

      // second and third errors: overflow, the first error's fields kept
      for (int k = 1; k < 3; k++) make_error(err_class_e'(c), k, l, agent, dummy);
      expect_log(err_class_e'(c), check_addr, first_line, first_agent, 3, 1,
                 {what, " after three errors"});
      tb_top.u_tests.u_ext.reg_write(REG_IRQ_STATUS, 32'hFF & ~bit_c);
      expect_irq(1, {what, " after three errors"});

      // W1C of its bit clears VALID and OVERFLOW and leaves the count
      tb_top.u_tests.u_ext.reg_write(REG_IRQ_STATUS, bit_c);
      expect_irq(0, {what, " after its clear"});
      tb_top.u_tests.u_ext.expect_reg(tb_top.u_tests.u_ext.reg_err(c, 2), 32'h0, 32'hC000_0000,
                                      {what, " ERR_INFO after its clear"});
      tb_top.u_tests.u_ext.expect_reg(REG_IRQ_STATUS, 32'h0, bit_c,
                                      {what, " IRQ_STATUS after its clear"});
      expect_count(err_class_e'(c), 3, {what, " after its clear"});
      tb_top.u_tests.u_ext.reg_write(tb_top.u_tests.u_ext.reg_err(c, 3), 32'h1234_5678);
      expect_count(err_class_e'(c), 0, {what, " after writing its count"});
      tb_top.u_tests.u_ext.reg_write(REG_IRQ_ENABLE, 32'h0);
    end

    // SF has no metadata: INJECT.META does nothing and a miss is served as usual
    if (tb_variant_md == 0) begin
      tb_top.u_tests.u_ext.reg_write(REG_INJECT, 32'h8);
      do_req(3, REQ_READ_SHARED, make_line(700, 1), agent);
      wait_idle();
      wait_cycles(10);
      expect_count(ERR_META, 0, "INJECT.META in SF");
      tb_top.u_tests.u_ext.reg_read(tb_top.u_tests.u_ext.reg_err(int'(ERR_META), 2), data);
      tb_check(data[31] == 1'b0, "INJECT.META in SF: ERR_META logged");
    end
  endtask

  // Clear against a new error on the same edge

  longint race_arrival;
  longint race_write_cycle;
  longint race_irq_rise;
  longint race_irq_fall;
  int race_agent = -1;
  bit race_irq_q = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (tb_top.fab_home_rsp_valid && int'(tb_top.fab_home_rsp.src) == race_agent &&
          tb_top.fab_home_rsp.opcode == RSP_COMP_ACK)
        race_arrival = tb_cycle;
      if (tb_top.apb_home_psel && tb_top.apb_home_penable && tb_top.apb_home_pwrite &&
          tb_top.home_apb_pready)
        race_write_cycle = tb_cycle;
      if (tb_top.home_irq && !race_irq_q) race_irq_rise = tb_cycle;
      if (!tb_top.home_irq && race_irq_q) race_irq_fall = tb_cycle;
      race_irq_q = tb_top.home_irq;
    end
  end

  // A stray COMP_ACK (ERR_PROTO) from an agent, sent after a delay
  task automatic send_stray(int agent, int delay);
    rsp_msg_t stray;
    wait_cycles(delay);
    stray = '0;
    stray.src = agent_id_t'(agent);
    stray.tgt = HOME_ID;
    stray.opcode = RSP_COMP_ACK;
    stray.txn = agent_txn_t'(30);
    stray.home_txn = trk_id_t'(30);
    race_agent = agent;
    race_arrival = -1;
    agent_send(agent, msg_rsp(stray));
  endtask

  task automatic write_after(logic [APB_ADDR_W-1:0] addr, logic [31:0] value, int delay);
    wait_cycles(delay);
    tb_top.u_tests.u_ext.reg_write(addr, value);
  endtask

  // The slice's logging delay does not depend on traffic, so the edge an error reaches the
  // registers is found once from home_irq: it rises a fixed number of cycles after the edge that
  // sets VALID and falls as many cycles after the edge of a clearing write. Each trial then sends
  // a stray response at a different distance from a clearing write, and the expected result
  // follows from which edge came first.
  task automatic t_clear_race(output string reason);
    logic [31:0] proto_bit;
    int irq_delay;
    int log_delay;
    int offset;
    longint error_edge;
    int same_edge_logs;
    int same_edge_counts;
    logic [31:0] info;
    logic [31:0] count;
    reason = "";
    proto_bit = 32'h1 << int'(ERR_PROTO);

    // delays from the irq
    tb_top.u_tests.u_ext.reg_write(REG_IRQ_ENABLE, proto_bit);
    race_irq_rise = -1;
    send_stray(9, 0);
    wait_cycles(40);
    tb_check(race_arrival >= 0 && race_irq_rise > race_arrival, $sformatf(
             "clear race: stray response at cycle %0d, interrupt rose at %0d", race_arrival,
             race_irq_rise));
    race_irq_fall = -1;
    tb_top.u_tests.u_ext.reg_write(REG_IRQ_STATUS, proto_bit);
    wait_cycles(10);
    irq_delay = int'(race_irq_fall - race_write_cycle);
    log_delay = int'(race_irq_rise - race_arrival) - irq_delay;
    $display("clear race: VALID set %0d cycles after the response arrives, home_irq follows by %0d",
             log_delay, irq_delay);
    tb_check(race_irq_fall > race_write_cycle && log_delay >= 0 && log_delay <= 8, $sformatf(
             "clear race: interrupt fell at %0d after the write at %0d, log delay %0d",
             race_irq_fall, race_write_cycle, log_delay));
    if (log_delay < 0 || log_delay > 8) return;

    same_edge_logs = 0;
    same_edge_counts = 0;
    for (int trial = 0; trial < 16; trial++) begin
      offset = trial - 4;

      // IRQ_STATUS: a valid log from agent 10, then agent 11's error near the clear
      send_stray(10, 0);
      wait_cycles(30);
      fork
        send_stray(11, (offset < 0) ? -offset : 0);
        write_after(REG_IRQ_STATUS, proto_bit, (offset > 0) ? offset : 0);
      join
      wait_cycles(30);
      error_edge = race_arrival + log_delay;
      tb_top.u_tests.u_ext.reg_read(tb_top.u_tests.u_ext.reg_err(int'(ERR_PROTO), 2), info);
      if (error_edge < race_write_cycle) begin
        tb_check(info[31:30] == 2'b00, $sformatf(
                 "clear race: error %0d cycles before the clear, ERR_INFO %h, expected cleared",
                 race_write_cycle - error_edge, info));
      end else begin
        if (error_edge == race_write_cycle) same_edge_logs++;
        tb_check(info[31:30] == 2'b10 && info[4:0] == 5'd11, $sformatf(
                 "clear race: error %0d cycles after the clear, ERR_INFO %h, expected VALID and agent 11 without OVERFLOW",
                 error_edge - race_write_cycle, info));
      end
      tb_top.u_tests.u_ext.reg_write(REG_IRQ_STATUS, proto_bit);

      // ERR_COUNT: a count of at least one, then agent 11's error near the write of the count
      send_stray(10, 0);
      wait_cycles(30);
      fork
        send_stray(11, (offset < 0) ? -offset : 0);
        write_after(tb_top.u_tests.u_ext.reg_err(int'(ERR_PROTO), 3), 32'h0, (offset > 0) ? offset : 0);
      join
      wait_cycles(30);
      error_edge = race_arrival + log_delay;
      tb_top.u_tests.u_ext.reg_read(tb_top.u_tests.u_ext.reg_err(int'(ERR_PROTO), 3), count);
      if (error_edge == race_write_cycle) same_edge_counts++;
      tb_check(count[15:0] == ((error_edge < race_write_cycle) ? 16'd0 : 16'd1), $sformatf(
               "clear race: error %0d cycles after the count was written, ERR_COUNT %0d",
               error_edge - race_write_cycle, count[15:0]));
      tb_top.u_tests.u_ext.reg_write(REG_IRQ_STATUS, proto_bit);
    end
    tb_check(same_edge_logs > 0 && same_edge_counts > 0, $sformatf(
             "clear race: %0d log clears and %0d count writes met an error on the same edge",
             same_edge_logs, same_edge_counts));
    race_agent = -1;
    tb_top.u_tests.u_ext.reg_write(REG_IRQ_ENABLE, 32'h0);
  endtask

  // Dispatch
  `WF_TB_DISPATCH(owned)

  // Grants spent on refused and malformed requests

  localparam int BAD_WAVES = 12;
  localparam int BAD_PER_AGENT = 8;
  localparam int IO_READS_PER_WAVE = 16;

  function automatic int presented_since(int first);
    int n;
    n = 0;
    for (int i = first; i < req_log.size(); i++) if (req_log[i].sends > 0) n++;
    return n;
  endfunction

  function automatic int bad_total(bad_kind_e kind);
    int n;
    n = 0;
    for (int a = 0; a < NUM_AGENTS; a++) n += bad_sent[a][kind];
    return n;
  endfunction

  // A request the home must answer with RSP_ERR: another slice's line, an opcode of the other
  // agent type, or an atomic (every atomic of these tests is malformed)
  function automatic bit refused_rec(int i);
    if (slice_of(req_log[i].line_addr) != slice_id_t'(knob_slice)) return 1;
    if (req_log[i].opcode == REQ_ATOMIC) return 1;
    return (req_log[i].agent < NUM_CACHE_AGENTS) == (class_of(req_log[i].opcode) == CLS_IO);
  endfunction

  task automatic read_active(output int active);
    logic [31:0] status;
    tb_top.u_tests.u_ext.reg_read(REG_STATUS, status);
    active = int'(status[15:8]);
  endtask

  // Each wave fills the shared entries with reads of the caching agents, so that the I/O agents'
  // reads are retried at once and later reads after their hold at the head of the COH queue.
  // Every grant the agents then get is spent on a request for another slice or a malformed
  // atomic, or goes with a request of an opcode the agent may not send, and the retried read is
  // sent again without it. A refused request's entry must come back at once, so over the waves
  // far more grants are spent that way than the tracker has entries, and at the end the tracker
  // is empty and a burst that takes every shared and I/O entry still runs. The hold lets about
  // one COH head be retried per RETRY_HOLD cycles while the entries are full, so it takes twelve
  // waves of 400-cycle memory to spend more grants on other slices than the tracker has entries.
  task automatic t_retry_grant_bad(output string reason);
    int first;
    int start;
    longint err_before;
    int refused;
    int refused_seen;
    int active;
    int peak;
    int worst;
    int io_retried;
    int not_done;
    int wrong_answer;
    int expected_peak;
    reason = "";
    start = req_log.size();
    err_before = tb_top.u_fabric.rsp_err_count;
    knob_axi_fixed_lat = 400;
    for (int wave = 0; wave < BAD_WAVES; wave++) begin
      first = req_log.size();
      for (int a = 1; a < NUM_CACHE_AGENTS; a++)
      for (int i = 0; i < 8; i++)
      push_req(a, REQ_READ_SHARED, make_line(wave * 128 + a * 8 + i, 4), tb_cycle);
      for (int guard = 0; guard < 1000 && presented_since(first) < 120; guard++) wait_cycles(1);
      tb_check(presented_since(first) == 120, $sformatf(
               "retry_grant_bad: wave %0d presented only %0d of 120 reads", wave, presented_since(
               first)));

      for (int a = 0; a < NUM_AGENTS; a++) grant_redirects[a] = BAD_PER_AGENT;
      for (int i = 0; i < IO_READS_PER_WAVE; i++) begin
        tb_top.u_tests.u_ext.push_io(IO0, REQ_IO_READ, make_line(wave * 32 + i, 5));
        tb_top.u_tests.u_ext.push_io(IO0 + 1, REQ_IO_READ, make_line(wave * 32 + 16 + i, 5));
      end
      wait_idle();
      for (int a = 0; a < NUM_AGENTS; a++) grant_redirects[a] = 0;
      // an entry frees a few cycles after its last message, and a malformed atomic's after its B
      tb_top.wait_axi_quiet();
      read_active(active);
      tb_check(active == 0, $sformatf(
               "retry_grant_bad: STATUS.ACTIVE %0d after wave %0d with nothing in flight", active,
               wave));
    end
    knob_axi_fixed_lat = 0;
    tb_top.wait_axi_quiet();
    wait_cycles(10);

    // every request of the waves completed, the refused and malformed ones with RSP_ERR only
    refused_seen = 0;
    not_done = 0;
    wrong_answer = 0;
    for (int i = start; i < req_log.size(); i++) begin
      if (!req_log[i].done) not_done++;
      if (refused_rec(i)) refused_seen++;
      if (refused_rec(i) != (req_log[i].data_src == -2)) wrong_answer++;
    end
    refused = bad_total(BAD_OTHER_SLICE) + bad_total(BAD_ATOMIC_OP) + bad_total(BAD_ATOMIC_ALIGN) +
        bad_total(BAD_OPCODE);
    $display(
        "retry_grant_bad: %0d requests, %0d refused or malformed: %0d for other slices, %0d atomics with op 7, %0d misaligned atomics, %0d opcodes of the other agent type",
        req_log.size() - start, refused, bad_total(BAD_OTHER_SLICE), bad_total(BAD_ATOMIC_OP),
        bad_total(BAD_ATOMIC_ALIGN), bad_total(BAD_OPCODE));
    tb_check(not_done == 0, $sformatf("retry_grant_bad: %0d requests never completed", not_done));
    tb_check(wrong_answer == 0, $sformatf(
             "retry_grant_bad: %0d requests answered against their kind (RSP_ERR or service)",
             wrong_answer));
    tb_check(refused_seen == refused, $sformatf(
             "retry_grant_bad: %0d refused requests recorded, the agents sent %0d", refused_seen,
             refused));
    tb_check(tb_top.u_fabric.rsp_err_count - err_before == longint'(refused), $sformatf(
             "retry_grant_bad: %0d RSP_ERR for %0d refused or malformed requests",
             tb_top.u_fabric.rsp_err_count - err_before, refused));
    tb_check(bad_total(BAD_OTHER_SLICE) > int'(TRK_ENTRIES), $sformatf(
             "retry_grant_bad: only %0d grants spent on other slices, fewer than the %0d entries",
             bad_total(BAD_OTHER_SLICE), TRK_ENTRIES));
    tb_check(bad_total(BAD_ATOMIC_OP) > 0 && bad_total(BAD_ATOMIC_ALIGN) > 0 &&
                 bad_total(BAD_OPCODE) > 0, "retry_grant_bad: a kind of bad request was never sent"
             );

    // the logs count what the model counts, and the model what the agents sent
    tb_check(tb_top.u_mon.model.err_slice_count == bad_total(BAD_OTHER_SLICE) &&
                 tb_top.u_mon.model.err_proto_count == bad_total(BAD_ATOMIC_OP) +
                 bad_total(BAD_ATOMIC_ALIGN) + bad_total(BAD_OPCODE), $sformatf(
             "retry_grant_bad: the model counts %0d ERR_SLICE and %0d ERR_PROTO",
             tb_top.u_mon.model.err_slice_count,
             tb_top.u_mon.model.err_proto_count
             ));
    expect_count(ERR_SLICE, tb_top.u_mon.model.err_slice_count, "retry_grant_bad");
    expect_count(ERR_PROTO, tb_top.u_mon.model.err_proto_count, "retry_grant_bad");
    tb_top.u_tests.u_ext.expect_reg(tb_top.u_tests.u_ext.reg_err(int'(ERR_SLICE), 2),
                                    32'hC000_0000, 32'hC000_0000, "retry_grant_bad ERR_SLICE log");
    tb_top.u_tests.u_ext.expect_reg(tb_top.u_tests.u_ext.reg_err(int'(ERR_PROTO), 2),
                                    32'hC000_0000, 32'hC000_0000, "retry_grant_bad ERR_PROTO log");
    tb_top.u_tests.u_ext.expect_reg(REG_IRQ_STATUS, 32'h3, 32'hFF, "retry_grant_bad IRQ_STATUS");
    read_active(active);
    tb_check(active == 0, $sformatf("retry_grant_bad: STATUS.ACTIVE %0d at the end", active));

    // the whole pool is still there. The caching agents' reads, which may use shared entries only,
    // take every one of them at once, and while they hold them the I/O agents' writes all find
    // room in their agents' reserves. A write frees its entry once its data is with the memory
    // interface, so the writes are judged by their retries rather than by the peak.
    first = req_log.size();
    expected_peak = int'(POOL_SHARED_SIZE);
    knob_axi_fixed_lat = 400;
    for (int a = 0; a < NUM_CACHE_AGENTS; a++)
    for (int i = 0; i < 8; i++) push_req(a, REQ_READ_SHARED, make_line(1200 + a * 8 + i, 4), tb_cycle);
    peak = 0;
    for (int guard = 0; guard < 100 && peak < expected_peak; guard++) begin
      read_active(active);
      if (active > peak) peak = active;
    end
    for (int i = 0; i < int'(wf_cfg_pkg::IO_WRITE_WINDOW); i++) begin
      tb_top.u_tests.u_ext.push_io(IO0, REQ_IO_WRITE, make_line(1400 + i, 5));
      tb_top.u_tests.u_ext.push_io(IO0 + 1, REQ_IO_WRITE, make_line(1420 + i, 5));
    end
    while (!tb_idle()) begin
      read_active(active);
    end
    knob_axi_fixed_lat = 0;
    worst = 0;
    io_retried = 0;
    not_done = 0;
    for (int i = first; i < req_log.size(); i++) begin
      if (!req_log[i].done || req_log[i].data_src == -2) not_done++;
      if (req_log[i].agent < NUM_CACHE_AGENTS && req_log[i].retries > worst) worst = req_log[i].retries;
      if (req_log[i].agent >= NUM_CACHE_AGENTS && req_log[i].retries > 0) io_retried++;
    end
    $display("retry_grant_bad: final burst of %0d requests, STATUS.ACTIVE peak %0d",
             req_log.size() - first, peak);
    tb_check(req_log.size() - first == NUM_CACHE_AGENTS * 8 + 2 * int'(wf_cfg_pkg::IO_WRITE_WINDOW) && not_done == 0,
             $sformatf("retry_grant_bad: %0d requests of the final burst not served", not_done));
    tb_check(peak == expected_peak, $sformatf(
             "retry_grant_bad: STATUS.ACTIVE peaked at %0d with the shared entries filling, expected %0d",
             peak, expected_peak));
    tb_check(worst <= 1, $sformatf("retry_grant_bad: a read was retried %0d times", worst));
    tb_check(io_retried == 0, $sformatf(
             "retry_grant_bad: %0d I/O writes retried within their agent's reserve", io_retried));
  endtask

  // Park table and I/O byte-enable store parity

  localparam logic [31:0] INJECT_PARK = 32'h10;
  localparam logic [31:0] INJECT_IO_BE = 32'h20;

  // Home transaction of each DATA_PULL, by puller and transaction
  trk_id_t pull_home_txn[int];

  always @(posedge clk) begin
    if (rst_n && tb_top.home_fab_rsp_valid && tb_top.home_fab_rsp.opcode == RSP_DATA_PULL)
      pull_home_txn[rec_key(
        int'(tb_top.home_fab_rsp.tgt), tb_top.home_fab_rsp.txn
      )] = tb_top.home_fab_rsp.home_txn;
  end

  task automatic arm_inject(logic [31:0] value, string what);
    tb_top.u_tests.u_ext.reg_write(REG_INJECT, value);
    tb_top.u_tests.u_ext.expect_reg(REG_INJECT, 32'h0, '1, {what, ": INJECT read back"});
  endtask

  task automatic wait_done(int first, int count);
    int done;
    done = 0;
    while (done < count) begin
      @(posedge clk);
      done = 0;
      for (int i = first; i < req_log.size(); i++) if (req_log[i].done) done++;
    end
  endtask

  // Every way of one set is held by a read whose CompAck the fabric keeps back, so a miss to the
  // set parks. With INJECT.PARK armed its park row is stored bad: when the first way frees, the
  // replay is dropped, ERR_DIR_CE names the reader's tracker entry and agent 31, and the lookup
  // issued again is served as usual. Requests that do not park leave the injection armed, and
  // arming it twice arms one error.
  task automatic t_park_parity(output string reason);
    logic [31:0] parks_before;
    logic [31:0] parks_after;
    int ways;
    int first;
    int idx;
    int key;
    trk_id_t entry;
    line_addr_t l;
    reason = "";
    ways = (tb_variant_md != 0) ? 8 : int'(SF_WAYS);
    tb_top.u_tests.u_ext.reg_write(REG_IRQ_ENABLE, 32'h0);

    // armed, and left armed by lookups that do not park
    arm_inject(INJECT_PARK, "park parity");
    do_req(14, REQ_READ_SHARED, make_line(1500, 1), idx);
    do_req(15, REQ_READ_UNIQUE, make_line(1501, 1), idx);
    wait_idle();
    wait_cycles(10);
    expect_count(ERR_DIR_CE, 0, "park parity before any lookup parked");
    arm_inject(INJECT_PARK, "park parity, armed again");

    // every way of the set busy
    first = req_log.size();
    for (int w = 0; w < ways; w++) begin
      l = (tb_variant_md != 0) ? make_md_line(310, w) : make_line(900, 1 + w);
      fab_hold_next[w][CH_RSP] += 400 + 4 * w;
      push_req(w, REQ_READ_SHARED, l, tb_cycle);
    end
    wait_done(first, ways);
    tb_top.u_tests.u_ext.read_event_count(PERF_DIR_PARK, parks_before);

    // the miss parks with a bad row and is issued again when the first way frees
    first = req_log.size();
    l = (tb_variant_md != 0) ? make_md_line(310, 50) : make_line(900, 30);
    push_req(13, REQ_READ_SHARED, l, tb_cycle);
    wait_cycles(60);
    tb_top.u_tests.u_ext.read_event_count(PERF_DIR_PARK, parks_after);
    tb_check(parks_after > parks_before, "park parity: the miss to a set of busy ways did not park");
    tb_check(!req_log[first].done, "park parity: the miss was served while every way was busy");
    expect_count(ERR_DIR_CE, 0, "park parity while the miss is parked");
    wait_idle();
    tb_top.wait_axi_quiet();
    wait_cycles(10);

    idx = tb_top.u_tests.last_rec(13, l, REQ_READ_SHARED, first);
    tb_top.u_tests.expect_rec(idx, GS_E, HOME, 0, "park parity: miss issued again");
    key = rec_key(13, req_log[first].txn);
    entry = comp_home_txn.exists(key) ? comp_home_txn[key] : '0;
    tb_check(comp_home_txn.exists(key), "park parity: no COMP_DATA seen for the miss");
    expect_log(ERR_DIR_CE, 1, line_addr_t'(entry), HOME, 1, 0, "park parity");
    tb_top.u_tests.expect_no_errors("park parity", int'(ERR_DIR_CE));
    tb_top.u_tests.u_ext.expect_reg(REG_IRQ_STATUS, 32'h4, 32'hFF, "park parity IRQ_STATUS");

    // the interrupt follows ERR_DIR_CE's enable
    tb_top.u_tests.u_ext.reg_write(REG_IRQ_ENABLE, 32'hFB);
    expect_irq(0, "park parity with every other class enabled");
    tb_top.u_tests.u_ext.reg_write(REG_IRQ_ENABLE, 32'h4);
    expect_irq(1, "park parity with ERR_DIR_CE enabled");
    tb_top.u_tests.u_ext.reg_write(REG_IRQ_STATUS, 32'h4);
    expect_irq(0, "park parity after the log was cleared");
    tb_top.u_tests.u_ext.reg_write(REG_IRQ_ENABLE, 32'h0);

    // used up: a second miss that parks in the same way is replayed without an error
    first = req_log.size();
    for (int w = 0; w < ways; w++) begin
      l = (tb_variant_md != 0) ? make_md_line(311, w) : make_line(901, 1 + w);
      fab_hold_next[w][CH_RSP] += 300 + 4 * w;
      push_req(w, REQ_READ_SHARED, l, tb_cycle);
    end
    wait_done(first, ways);
    l = (tb_variant_md != 0) ? make_md_line(311, 50) : make_line(901, 30);
    do_req(13, REQ_READ_SHARED, l, idx);
    tb_top.u_tests.expect_rec(idx, GS_E, HOME, 0, "park parity: a later parked miss");
    wait_idle();
    wait_cycles(10);
    expect_count(ERR_DIR_CE, 1, "park parity after a second parked miss");
  endtask

  // INJECT.IO_BE spoils the byte enables of the next WR_DATA beat written to the data buffer, so
  // that beat's byte 0 enable is stored inverted. A full write or a partial write merged over a
  // dirty line does not read them and uses the error up without effect. A partial write over
  // memory goes out with the enables as read and both beats poisoned, ERR_BUF_PAR names
  // {slot, beat} and agent 31, the writer gets COMP, and the next reader gets poison.
  task automatic t_io_be_parity(output string reason);
    line_addr_t full_line;
    line_addr_t dirty_line;
    line_addr_t bad_line;
    line_addr_t clean_line;
    line_data_t data;
    line_data_t old;
    line_be_t be;
    line_be_t be_read;
    trk_id_t slot;
    int idx;
    int key;
    reason = "";
    full_line = make_line(1510, 6);
    dirty_line = make_line(1511, 6);
    bad_line = make_line(1512, 6);
    clean_line = make_line(1513, 6);
    tb_top.u_tests.u_ext.reg_write(REG_IRQ_ENABLE, 32'h0);

    // a full write takes the error and ignores it
    arm_inject(INJECT_IO_BE, "byte-enable parity");
    tb_top.u_mon.model.io_be_beat = 0;
    tb_top.u_tests.u_ext.io_req(IO0, REQ_IO_WRITE, full_line, tb_top.u_tests.u_ext.random_line(),
                                '1, '0, idx);
    wait_idle();
    tb_top.wait_axi_quiet();
    wait_cycles(10);
    expect_count(ERR_BUF_PAR, 0, "byte-enable parity on a full write");
    expect_mem_poison(full_line, 2'b00, "byte-enable parity on a full write");

    // a partial write merged over a holder's dirty line ignores it too
    make_modified(2, dirty_line, 64'h0bad_0be0_0000_0001);
    arm_inject(INJECT_IO_BE, "byte-enable parity");
    tb_top.u_mon.model.io_be_beat = 0;
    be = {32'h0000_ffff, 32'hff00_00ff};
    tb_top.u_tests.u_ext.io_req(IO0, REQ_IO_WRITE_PARTIAL, dirty_line,
                                tb_top.u_tests.u_ext.random_line(), be, '0, idx);
    wait_idle();
    tb_top.wait_axi_quiet();
    wait_cycles(10);
    expect_count(ERR_BUF_PAR, 0, "byte-enable parity on a partial write over a dirty line");
    expect_mem_poison(dirty_line, 2'b00, "byte-enable parity on a partial write over a dirty line");

    // a partial write over memory, armed twice for one error. Byte 0 of each beat is enabled, so
    // the inverted enable leaves memory's old byte 0 in place.
    arm_inject(INJECT_IO_BE, "byte-enable parity");
    arm_inject(INJECT_IO_BE, "byte-enable parity, armed again");
    tb_top.u_mon.model.io_be_beat = 0;
    old = golden_read(bad_line);
    data = tb_top.u_tests.u_ext.random_line();
    be = {32'h00f0_0ff1, 32'h8000_3c01};
    be_read = be;
    be_read[0] = 1'b0;
    tb_top.u_tests.u_ext.io_req(IO0, REQ_IO_WRITE_PARTIAL, bad_line, data, be, '0, idx);
    key = rec_key(IO0, req_log[idx].txn);
    tb_check(pull_home_txn.exists(key), "byte-enable parity: no DATA_PULL seen for the write");
    slot = pull_home_txn.exists(key) ? pull_home_txn[key] : '0;
    tb_check(req_log[idx].done && req_log[idx].data_src != -2,
             "byte-enable parity: the partial write did not get its COMP");
    wait_idle();
    tb_top.wait_axi_quiet();
    wait_cycles(10);
    // memory holds what the enables as read wrote, poisoned
    golden_mem[bad_line] = tb_top.u_tests.u_ext.merge_line(old, data, be_read);
    tb_check(mem_read(bad_line) == golden_mem[bad_line], $sformatf(
             "byte-enable parity: line %h holds %h in memory, expected %h with enables %h",
             bad_line, mem_read(bad_line), golden_mem[bad_line], be_read));
    expect_mem_poison(bad_line, 2'b11, "byte-enable parity on a partial write over memory");
    expect_log(ERR_BUF_PAR, 1, line_addr_t'({slot, 1'b0}), HOME, 1, 0, "byte-enable parity");
    tb_top.u_tests.expect_no_errors("byte-enable parity", int'(ERR_BUF_PAR));
    tb_top.u_tests.u_ext.expect_reg(REG_IRQ_STATUS, 32'h40, 32'hFF, "byte-enable parity IRQ_STATUS");

    // the interrupt follows ERR_BUF_PAR's enable
    tb_top.u_tests.u_ext.reg_write(REG_IRQ_ENABLE, 32'hBF);
    expect_irq(0, "byte-enable parity with every other class enabled");
    tb_top.u_tests.u_ext.reg_write(REG_IRQ_ENABLE, 32'h40);
    expect_irq(1, "byte-enable parity with ERR_BUF_PAR enabled");
    tb_top.u_tests.u_ext.reg_write(REG_IRQ_STATUS, 32'h40);
    expect_irq(0, "byte-enable parity after the log was cleared");
    tb_top.u_tests.u_ext.reg_write(REG_IRQ_ENABLE, 32'h0);

    // the next reader of the line gets both beats poisoned
    expect_poison[bad_line] = 1;
    do_req(5, REQ_READ_SHARED, bad_line, idx);
    expect_comp_poison(idx, 2'b11, "byte-enable parity: read after the write");

    // used up: the next partial write over memory is clean
    be = {32'hffff_0001, 32'h0000_0f01};
    tb_top.u_tests.u_ext.io_req(IO0, REQ_IO_WRITE_PARTIAL, clean_line,
                                tb_top.u_tests.u_ext.random_line(), be, '0, idx);
    wait_idle();
    tb_top.wait_axi_quiet();
    wait_cycles(10);
    expect_mem_poison(clean_line, 2'b00, "byte-enable parity after the error was used");
    expect_count(ERR_BUF_PAR, 1, "byte-enable parity after the error was used");
  endtask

  // Write-queue byte-enable copies, and the MD committed state and metadata table rows

  localparam logic [31:0] INJECT_WQ_BE = 32'h40;
  localparam logic [31:0] INJECT_COMMIT = 32'h80;
  localparam logic [31:0] INJECT_DMETA = 32'h100;
  localparam logic [31:0] INJECT_WAIT = 32'h200;
  localparam int FILLER = 15;

  // Data writes on AXI by line, and the home transaction of each response to an agent
  int data_writes[line_addr_t];
  trk_id_t rsp_home_txn[int];
  trk_id_t fwd_home_txn[line_addr_t];

  always @(posedge clk) begin
    if (rst_n) begin
      if (tb_top.home_axi_awvalid && tb_top.axi_home_awready && tb_top.home_axi_awlen != 8'd0) begin
        line_addr_t l;
        l = tb_top.home_axi_awaddr[ADDR_W-1:LINE_OFS_W];
        if (!data_writes.exists(l)) data_writes[l] = 0;
        data_writes[l]++;
      end
      if (tb_top.home_fab_snp_valid && tb_top.home_fab_snp.opcode == SNP_FWD_SHARED)
        fwd_home_txn[tb_top.home_fab_snp.line_addr] = tb_top.home_fab_snp.home_txn;
      if (tb_top.home_fab_rsp_valid)
        rsp_home_txn[rec_key(
          int'(tb_top.home_fab_rsp.tgt), tb_top.home_fab_rsp.txn
        )] = tb_top.home_fab_rsp.home_txn;
    end
  end

  task automatic wait_first_write(line_addr_t l);
    int guard;
    guard = 0;
    while (data_writes_of(
        l
    ) == 0 && guard < 100) begin
      @(posedge clk);
      guard++;
    end
  endtask

  function automatic int data_writes_of(line_addr_t l);
    return data_writes.exists(l) ? data_writes[l] : 0;
  endfunction

  task automatic clear_log(err_class_e cls);
    tb_top.u_tests.u_ext.reg_write(REG_IRQ_STATUS, 32'h1 << int'(cls));
    tb_top.u_tests.u_ext.reg_write(tb_top.u_tests.u_ext.reg_err(int'(cls), 3), 32'h0);
  endtask

  task automatic expect_active_zero(string what);
    int active;
    read_active(active);
    tb_check(active == 0, $sformatf("%s: STATUS.ACTIVE reads %0d after the traffic", what, active));
  endtask

  task automatic settle();
    wait_idle();
    tb_top.wait_axi_quiet();
    wait_cycles(10);
  endtask

  // The owner's dirty Victim, and the data buffer slot that its DATA_PULL names
  task automatic victim_dirty(int agent, line_addr_t l, output trk_id_t slot);
    int first;
    int idx;
    int key;
    first = req_log.size();
    push_cmd(agent, CMD_EVICT, l, tb_cycle);
    wait_idle();
    idx = tb_top.u_tests.last_rec(agent, l, REQ_VICTIM_DIRTY, first);
    tb_check(idx >= 0 && req_log[idx].done, $sformatf(
             "dirty Victim of line %h from agent %0d did not complete", l, agent));
    key = (idx >= 0) ? rec_key(agent, req_log[idx].txn) : -1;
    tb_check(pull_home_txn.exists(key), $sformatf("no DATA_PULL seen for the Victim of line %h", l
             ));
    slot = pull_home_txn.exists(key) ? pull_home_txn[key] : '0;
  endtask

  // MD: misses in the line's directory-cache set until its dirty entry has been written back
  task automatic md_write_back(line_addr_t l, ref int next_k);
    int prior;
    int tries;
    int idx;
    prior = tb_top.u_tests.u_md.meta_writes(l);
    tries = 0;
    while (tb_top.u_tests.u_md.meta_writes(
        l
    ) == prior && tries < 40) begin
      do_req(FILLER, REQ_READ_SHARED, make_md_line(md_set_of_line(l), next_k), idx);
      next_k++;
      tries++;
      wait_cycles(4);
    end
    tb_check(tb_top.u_tests.u_md.meta_writes(l) > prior, $sformatf(
             "line %h was not written back after %0d misses in its set", l, tries));
    settle();
  endtask

  // INJECT.WQ_BE spoils bit 0 of the second byte-enable copy in the next write-queue row write
  // that enables byte 0. Requests that write nothing leave it armed. A dirty Victim's write then goes out with
  // full strobes and WUSER on both beats, ERR_BUF_PAR names {slot, 0} and agent 31, and the next
  // reader gets poison. The combine case holds the B of the line's first write for 1000 cycles,
  // so a second write of the line waits in the queue and a third is merged into it with the error
  // armed.
  task automatic t_wq_be_parity(output string reason);
    line_addr_t vic_line;
    line_addr_t read_line;
    line_addr_t clean_line;
    line_addr_t merge_line;
    line_be_t be[3];
    trk_id_t slot;
    trk_id_t clean_slot;
    int idx;
    int key;
    int word;
    reason = "";
    if (tb_variant_md != 0) begin
      vic_line   = make_md_line(140, 0);
      read_line  = make_md_line(141, 0);
      clean_line = make_md_line(142, 0);
      merge_line = make_md_line(143, 0);
    end else begin
      vic_line   = make_line(1520, 7);
      read_line  = make_line(1521, 7);
      clean_line = make_line(1522, 7);
      merge_line = make_line(1523, 7);
    end
    tb_top.u_tests.u_ext.reg_write(REG_IRQ_ENABLE, 32'h0);

    // armed, and left armed by a read
    make_modified(1, vic_line, 64'h5157_0000_0000_0001);
    wait_idle();
    arm_inject(INJECT_WQ_BE, "write-queue byte enables");
    do_req(3, REQ_READ_SHARED, read_line, idx);
    settle();
    expect_count(ERR_BUF_PAR, 0, "write-queue byte enables after a read");

    // a full-line write: the owner's dirty Victim
    tb_top.u_mon.model.wq_be_lines[vic_line] = 1;
    victim_dirty(1, vic_line, slot);
    settle();
    tb_check(data_writes_of(vic_line) == 1, $sformatf(
             "write-queue byte enables: %0d data writes of the Victim's line, expected 1",
             data_writes_of(
                 vic_line
             )
             ));
    tb_check(mem_read(vic_line) == golden_read(vic_line), $sformatf(
             "write-queue byte enables: line %h holds %h in memory, expected %h",
             vic_line,
             mem_read(
                 vic_line
             ),
             golden_read(
                 vic_line
             )
             ));
    expect_mem_poison(vic_line, 2'b11, "write-queue byte enables on a Victim");
    expect_log(ERR_BUF_PAR, 1, line_addr_t'({slot, 1'b0}), HOME, 1, 0,
               "write-queue byte enables on a Victim");
    tb_top.u_tests.expect_no_errors("write-queue byte enables on a Victim", int'(ERR_BUF_PAR));
    tb_top.u_tests.u_ext.expect_reg(REG_IRQ_STATUS, 32'h40, 32'hFF,
                                    "write-queue byte enables IRQ_STATUS");

    // another agent reads the line poisoned
    expect_poison[vic_line] = 1;
    do_req(4, REQ_READ_SHARED, vic_line, idx);
    expect_comp_poison(idx, 2'b11, "write-queue byte enables: read after the Victim");
    tb_top.u_tests.expect_grant(idx, GS_E, HOME, 0,
                                "write-queue byte enables: read after the Victim");

    // used up: the next Victim is clean
    make_modified(2, clean_line, 64'h5157_0000_0000_0002);
    wait_idle();
    victim_dirty(2, clean_line, clean_slot);
    settle();
    expect_mem_poison(clean_line, 2'b00, "write-queue byte enables after the error was used");
    do_req(5, REQ_READ_SHARED, clean_line, idx);
    expect_comp_poison(idx, 2'b00, "write-queue byte enables: clean line read");
    expect_count(ERR_BUF_PAR, 1, "write-queue byte enables after the error was used");
    clear_log(ERR_BUF_PAR);

    // A combine: the second write waits for the first write's B, and the third merges into it.
    // Only a row write that enables byte 0 can take the error, so the third write enables it.
    // In SF these are partial I/O writes. In MD an I/O write of a line left in I misses the
    // directory cache and waits for a metadata read, which is held behind the earlier write's B,
    // so the writes never meet in the queue. The MD combine is made of the dirty write-backs of
    // forwards instead, which hit the directory cache.
    knob_axi_b_lat = 1000;
    if (tb_variant_md != 0) begin
      make_modified(1, merge_line, 64'h5157_0000_0000_0003);
      wait_idle();
      do_req(2, REQ_READ_SHARED, merge_line, idx);
      wait_first_write(merge_line);
      do_req(1, REQ_UPGRADE, merge_line, idx);
      tb_top.u_tests.u_ext.store_word(1, merge_line, 64'h5157_0000_0000_0004, word);
      do_req(3, REQ_READ_SHARED, merge_line, idx);
      tb_check(fwd_home_txn.exists(merge_line),
               "write-queue byte enables: no forward seen for the queued write-back");
      slot = fwd_home_txn.exists(merge_line) ? fwd_home_txn[merge_line] : '0;
      wait_cycles(20);
      tb_top.u_mon.model.wq_be_lines[merge_line] = 1;
      arm_inject(INJECT_WQ_BE, "write-queue byte enables, combine");
      do_req(1, REQ_UPGRADE, merge_line, idx);
      tb_top.u_tests.u_ext.store_word(1, merge_line, 64'h5157_0000_0000_0005, word);
      do_req(4, REQ_READ_SHARED, merge_line, idx);
    end else begin
      be[0] = line_be_t'(64'h0000_00FF_0000_0F00);
      be[1] = line_be_t'(64'h0000_FF00_0000_F000);
      be[2] = line_be_t'(64'h00FF_0000_00F0_0001);
      tb_top.u_tests.u_ext.io_req(IO0, REQ_IO_WRITE_PARTIAL, merge_line,
                                  tb_top.u_tests.u_ext.random_line(), be[0], '0, idx);
      wait_first_write(merge_line);
      tb_top.u_tests.u_ext.io_req(IO0, REQ_IO_WRITE_PARTIAL, merge_line,
                                  tb_top.u_tests.u_ext.random_line(), be[1], '0, idx);
      key = rec_key(IO0, req_log[idx].txn);
      tb_check(pull_home_txn.exists(key),
               "write-queue byte enables: no DATA_PULL for the queued write");
      slot = pull_home_txn.exists(key) ? pull_home_txn[key] : '0;
      wait_cycles(20);
      tb_top.u_mon.model.wq_be_lines[merge_line] = 1;
      arm_inject(INJECT_WQ_BE, "write-queue byte enables, combine");
      tb_top.u_tests.u_ext.io_req(IO0, REQ_IO_WRITE_PARTIAL, merge_line,
                                  tb_top.u_tests.u_ext.random_line(), be[2], '0, idx);
    end
    wait_cycles(20);
    tb_check(data_writes_of(merge_line) == 1, $sformatf(
             "write-queue byte enables: %0d data writes before the first write's B, expected 1",
             data_writes_of(
                 merge_line
             )
             ));
    knob_axi_b_lat = 0;
    settle();
    tb_check(data_writes_of(merge_line) == 2, $sformatf(
             "write-queue byte enables: %0d data writes for three writes of the line, expected 2",
             data_writes_of(
                 merge_line
             )
             ));
    tb_check(mem_read(merge_line) == golden_read(merge_line), $sformatf(
             "write-queue byte enables: line %h holds %h in memory, expected %h",
             merge_line,
             mem_read(
                 merge_line
             ),
             golden_read(
                 merge_line
             )
             ));
    expect_mem_poison(merge_line, 2'b11, "write-queue byte enables on a combined write");
    expect_log(ERR_BUF_PAR, 1, line_addr_t'({slot, 1'b0}), HOME, 1, 0,
               "write-queue byte enables on a combined write");
    expect_poison[merge_line] = 1;
    do_req(6, REQ_READ_SHARED, merge_line, idx);
    expect_comp_poison(idx, 2'b11, "write-queue byte enables: read after the combined write");
    expect_mem_poison(clean_line, 2'b00, "write-queue byte enables: other line");
    tb_top.u_tests.expect_no_errors("write-queue byte enables", int'(ERR_BUF_PAR));
    expect_active_zero("write-queue byte enables");
  endtask

  // INJECT.COMMIT spoils two bits of the next committed state kept for a data write. MD: the
  // dirty Victim's write carries the word on AWUSER uncorrectable, ERR_META names the line and
  // agent 31, and the line's next directory-cache miss broadcasts. SF: no effect.
  task automatic t_commit_parity(output string reason);
    line_addr_t l;
    line_addr_t clean_line;
    logic [META_W-1:0] word;
    trk_id_t slot;
    int idx;
    int prior;
    int next_k;
    reason = "";
    tb_top.u_tests.u_ext.reg_write(REG_IRQ_ENABLE, 32'h0);
    if (tb_variant_md == 0) begin
      l = make_line(1530, 7);
      make_modified(1, l, 64'h5143_0000_0000_0001);
      wait_idle();
      arm_inject(INJECT_COMMIT, "committed state in SF");
      victim_dirty(1, l, slot);
      settle();
      expect_mem_poison(l, 2'b00, "committed state in SF");
      do_req(2, REQ_READ_SHARED, l, idx);
      tb_top.u_tests.expect_grant(idx, GS_E, HOME, 0, "committed state in SF");
      expect_comp_poison(idx, 2'b00, "committed state in SF");
      settle();
      tb_top.u_tests.expect_no_errors("committed state in SF");
      expect_active_zero("committed state in SF");
      return;
    end

    // the Victim's own commit keeps the bad word, and its write carries it
    l = make_md_line(150, 0);
    clean_line = make_md_line(151, 0);
    make_modified(1, l, 64'h5143_0000_0000_0001);
    wait_idle();
    arm_inject(INJECT_COMMIT, "committed state");
    tb_top.u_tests.u_md.awuser_bad_lines[l] = 1;
    victim_dirty(1, l, slot);
    settle();
    tb_check(tb_top.u_tests.u_md.awuser_bad_seen.exists(l), $sformatf(
             "committed state: no data write of line %h", l));
    word = tb_top.u_tests.u_md.awuser_bad_seen.exists(l) ? tb_top.u_tests.u_md.awuser_bad_seen[l] :
        '0;
    tb_check(tb_top.u_tests.u_md.meta_uncorrectable(word) && $countones(
             word ^ tb_top.u_tests.u_md.meta_encode(DIR_I, '0)) == 2, $sformatf(
             "committed state: AWUSER %h of the Victim's write is not state I with two bits flipped",
             word
             ));
    tb_check(
        mem_read(l) == golden_read(l), $sformatf(
        "committed state: line %h holds %h in memory, expected %h", l, mem_read(l), golden_read(l)
        ));
    expect_mem_poison(l, 2'b00, "committed state");
    expect_log(ERR_META, 1, l, HOME, 1, 0, "committed state");
    tb_top.u_tests.expect_no_errors("committed state", int'(ERR_META));

    // misses that fill the set push the line out of the directory cache, and its next miss
    // finds the bad word
    next_k = 1;
    for (int k = 0; k < 2 * MD_WAYS; k++) begin
      do_req(FILLER, REQ_READ_SHARED, make_md_line(150, next_k), idx);
      next_k++;
    end
    settle();
    tb_top.u_mon.model.meta_bad_lines[l] = 1;
    prior = tb_top.u_tests.u_md.invwb_of(l);
    do_req(2, REQ_READ_SHARED, l, idx);
    tb_top.u_tests.u_md.expect_broadcast(l, prior, "miss on the line written with bad metadata");
    tb_top.u_tests.expect_grant(idx, GS_E, HOME, 0, "miss on the line written with bad metadata");
    expect_comp_poison(idx, 2'b00, "miss on the line written with bad metadata");
    settle();
    expect_log(ERR_META, 1, l, HOME, 2, 1, "miss on the line written with bad metadata");

    // used up: the next Victim's write carries a good word, which the MD monitor checks
    make_modified(3, clean_line, 64'h5143_0000_0000_0002);
    wait_idle();
    victim_dirty(3, clean_line, slot);
    settle();
    expect_count(ERR_META, 2, "committed state after the error was used");
    expect_count(ERR_DIR_CE, 0, "committed state after the error was used");
    expect_active_zero("committed state");
  endtask

  // INJECT.DMETA spoils the next state row that a miss's metadata writes into the metadata
  // table, so the lookup that uses it broadcasts and ERR_META names the line and the requester.
  // The reference model takes it as it takes INJECT.META, for the next miss.
  task automatic t_dmeta_parity(output string reason);
    line_addr_t fresh;
    line_addr_t dirty_line;
    line_addr_t after;
    int idx;
    int prior;
    int next_k;
    reason = "";
    fresh = make_md_line(160, 0);
    dirty_line = make_md_line(161, 0);
    after = make_md_line(162, 0);
    tb_top.u_tests.u_ext.reg_write(REG_IRQ_ENABLE, 32'h0);

    // an uncached line
    arm_inject(INJECT_DMETA, "metadata table state");
    tb_top.u_mon.model.meta_armed = 1'b1;
    prior = tb_top.u_tests.u_md.invwb_of(fresh);
    do_req(2, REQ_READ_SHARED, fresh, idx);
    tb_top.u_tests.u_md.expect_broadcast(fresh, prior, "metadata table state, uncached line");
    tb_top.u_tests.expect_grant(idx, GS_E, HOME, 0, "metadata table state, uncached line");
    settle();
    expect_log(ERR_META, 1, fresh, 2, 1, 0, "metadata table state, uncached line");
    tb_top.u_tests.expect_no_errors("metadata table state, uncached line", int'(ERR_META));
    clear_log(ERR_META);

    // a line Modified in agent 1 and written back: its dirty answer serves the reader
    next_k = 1;
    make_modified(1, dirty_line, 64'h5144_0000_0000_0001);
    wait_idle();
    md_write_back(dirty_line, next_k);
    arm_inject(INJECT_DMETA, "metadata table state");
    tb_top.u_mon.model.meta_armed = 1'b1;
    prior = tb_top.u_tests.u_md.invwb_of(dirty_line);
    do_req(3, REQ_READ_SHARED, dirty_line, idx);
    tb_top.u_tests.u_md.expect_broadcast(dirty_line, prior,
                                         "metadata table state, line Modified elsewhere");
    tb_top.u_tests.expect_grant(idx, GS_E, HOME, 0,
                                "metadata table state, line Modified elsewhere");
    tb_check(copy_of(1, dirty_line) == GS_I, "metadata table state: the old owner kept its copy");
    settle();
    expect_log(ERR_META, 1, dirty_line, 3, 1, 0, "metadata table state, line Modified elsewhere");

    // used up
    prior = tb_top.u_tests.u_md.invwb_of(after);
    do_req(4, REQ_READ_SHARED, after, idx);
    tb_top.u_tests.u_md.expect_no_broadcast(after, prior, "miss after the error was used");
    tb_top.u_tests.expect_grant(idx, GS_E, HOME, 0, "miss after the error was used");
    settle();
    expect_count(ERR_META, 1, "metadata table state after the error was used");
    tb_top.u_tests.expect_no_errors("metadata table state", int'(ERR_META));
    expect_active_zero("metadata table state");
  endtask

  // INJECT.WAIT spoils the next waiting-request row. The replay or metadata-only read that reads
  // it is dropped and the tracker issues the lookup again, so the request is served as usual,
  // and ERR_DIR_CE names its tracker entry and agent 31. Three misses: a read of an uncached
  // line, a read of a line Exclusive elsewhere and written back, and an Upgrade whose entry was
  // written back.
  task automatic t_wait_parity(output string reason);
    line_addr_t fresh;
    line_addr_t owned_line;
    line_addr_t shared_line;
    line_addr_t after;
    trk_id_t entry;
    int idx;
    int first;
    int key;
    int prior;
    int next_k;
    reason = "";
    fresh = make_md_line(170, 0);
    owned_line = make_md_line(171, 0);
    shared_line = make_md_line(172, 0);
    after = make_md_line(173, 0);
    tb_top.u_tests.u_ext.reg_write(REG_IRQ_ENABLE, 32'h0);

    // an uncached line
    arm_inject(INJECT_WAIT, "waiting request");
    prior = tb_top.u_tests.u_md.invwb_of(fresh);
    do_req(2, REQ_READ_SHARED, fresh, idx);
    tb_top.u_tests.u_md.expect_no_broadcast(fresh, prior, "waiting request, uncached line");
    tb_top.u_tests.expect_grant(idx, GS_E, HOME, 0, "waiting request, uncached line");
    key = rec_key(2, req_log[idx].txn);
    tb_check(comp_home_txn.exists(key), "waiting request: no COMP_DATA seen");
    entry = comp_home_txn.exists(key) ? comp_home_txn[key] : '0;
    settle();
    expect_log(ERR_DIR_CE, 1, line_addr_t'(entry), HOME, 1, 0, "waiting request, uncached line");
    tb_top.u_tests.expect_no_errors("waiting request, uncached line", int'(ERR_DIR_CE));
    clear_log(ERR_DIR_CE);

    // Exclusive in agent 3 and written back: forwarded to the owner
    next_k = 1;
    do_req(3, REQ_READ_UNIQUE, owned_line, idx);
    wait_idle();
    md_write_back(owned_line, next_k);
    arm_inject(INJECT_WAIT, "waiting request");
    prior = tb_top.u_tests.u_md.invwb_of(owned_line);
    do_req(4, REQ_READ_SHARED, owned_line, idx);
    tb_top.u_tests.u_md.expect_no_broadcast(owned_line, prior, "waiting request, owned line");
    tb_top.u_tests.expect_grant(idx, GS_S, 3, 0, "waiting request, owned line");
    tb_check(fwd_home_txn.exists(owned_line), "waiting request: no forward seen");
    entry = fwd_home_txn.exists(owned_line) ? fwd_home_txn[owned_line] : '0;
    settle();
    expect_log(ERR_DIR_CE, 1, line_addr_t'(entry), HOME, 1, 0, "waiting request, owned line");
    clear_log(ERR_DIR_CE);

    // shared by 6 and 7 and written back: the Upgrade reads its metadata alone
    do_req(6, REQ_READ_SHARED, shared_line, idx);
    do_req(7, REQ_READ_SHARED, shared_line, idx);
    wait_idle();
    md_write_back(shared_line, next_k);
    arm_inject(INJECT_WAIT, "waiting request");
    prior = tb_top.u_tests.u_md.invwb_of(shared_line);
    first = req_log.size();
    push_req(6, REQ_UPGRADE, shared_line, tb_cycle);
    wait_idle();
    tb_check(tb_top.u_tests.u_md.meta_reads(shared_line) >= 1,
             "waiting request: the Upgrade read no metadata");
    tb_top.u_tests.u_md.expect_no_broadcast(shared_line, prior, "waiting request, Upgrade");
    idx = tb_top.u_tests.last_rec(6, shared_line, REQ_UPGRADE, first);
    tb_top.u_tests.expect_rec(idx, GS_E, HOME, 1, "waiting request, Upgrade");
    key = (idx >= 0) ? rec_key(6, req_log[idx].txn) : -1;
    tb_check(rsp_home_txn.exists(key), "waiting request: no UPG_ACK seen");
    entry = rsp_home_txn.exists(key) ? rsp_home_txn[key] : '0;
    settle();
    expect_log(ERR_DIR_CE, 1, line_addr_t'(entry), HOME, 1, 0, "waiting request, Upgrade");
    clear_log(ERR_DIR_CE);

    // used up
    do_req(8, REQ_READ_SHARED, after, idx);
    tb_top.u_tests.expect_grant(idx, GS_E, HOME, 0, "miss after the error was used");
    settle();
    expect_count(ERR_DIR_CE, 0, "waiting request after the error was used");
    tb_top.u_tests.expect_no_errors("waiting request");
    expect_active_zero("waiting request");
  endtask

endmodule
