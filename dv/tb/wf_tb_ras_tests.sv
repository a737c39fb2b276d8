// Top-level tests of error logging, poisoned data from caches and memory, and directory error injection
module wf_tb_ras_tests
  import wf_pkg::*;
  import wf_tb_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  localparam int HOME = int'(HOME_ID);
  localparam int IO0 = IO_AGENT_BASE;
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
      "io_ninth_partial", "ras_buf_parity", "ras_evict_count": ;
      "poison_evict_dirty", "poison_ue_dirty", "dir_ue_own_line": ;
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
      "ras_evict_count": t_evict_count(reason);
      "io_ninth_partial": t_io_ninth_partial(reason);
      "ras_buf_parity": t_buf_parity(reason);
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
  // SF set one at a time
  task automatic t_evict_count(output string reason);
    logic [31:0] count_before;
    logic [31:0] count_after;
    int model_before;
    int idx;
    reason = "";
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

endmodule
