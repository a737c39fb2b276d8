// Top-level tests of the MD provisional install, and the thrashing rate of both variants
`include "wf_tb_dispatch.svh"

module wf_tb_md_install_tests
  import wf_pkg::*;
  import wf_tb_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  localparam int HOME = int'(HOME_ID);
  localparam int MD_CACHE_WAYS = 8;
  localparam int FILLER = 15;
  localparam int IO0 = IO_AGENT_BASE;
  localparam int IO1 = IO_AGENT_BASE + 1;
  localparam int EVICT_TRIES = 40;
  localparam int STREAM_LINES = 256;
  localparam int STREAM_FULL_SETS = 32;
  // R held low between the beats of some reads, so a grant sent on the first beat shows; more
  // than this overloads R and the reads that wait for a read slot do not install provisionally
  localparam int STREAM_GAP = 4;
  localparam int BUSY_HOLD = 300;
  localparam int STALE_SET = 470;
  localparam int STALE_FILL_SET = 400;
  localparam int STALE_HELD = MD_WB_ENTRIES - 4;
  localparam int STALE_BUSY_HOLD = 2000;
  localparam int STALE_READ_LATENCY = 600;
  localparam int SLOTS_READ_LATENCY = 600;
  localparam int THRASH_SET0 = 200;
  localparam int THRASH_SETS = 160;
  localparam int THRASH_LEAD = 200;
  localparam int THRASH_SETTLE = 300;
  localparam int THRASH_WINDOW = 2000;
  localparam int THRASH_READS_PER_AGENT = 5;
  localparam int THRASH_READS_ASKED_MIN = 48;
  localparam int RETRY_VICTIMS_PER_AGENT = 128;
  localparam int RETRY_SETS = 256;
  localparam int RETRY_FILLS = 4352;
  localparam int RETRY_FILL_TAG = 16;
  // Whatever REQ order the fabric takes, requests must hold the tracker entries that caching
  // agents may use, and grants not yet resent only a few of them
  localparam int THRASH_AGENT_ENTRIES = POOL_SHARED_SIZE + RSV_VICTIM;
  localparam int THRASH_ORDER_IN_USE = 100;
  localparam int THRASH_ORDER_UNSENT = 2 * GRANT_CAP;

  `include "wf_tb_helpers.svh"

  // Port observations
  int line_reads_of[line_addr_t];
  int meta_reads_of[line_addr_t];
  int meta_writes_of[line_addr_t];
  int invwb_of_line[line_addr_t];
  int home_data_of[line_addr_t];
  int fwd_once_of[line_addr_t];
  longint read_end_of[line_addr_t];
  line_addr_t read_line_of_id[int];
  bit read_is_line_of_id[int];
  longint meta_writes_total;
  line_addr_t last_meta_line;
  longint line_reads_total;
  longint meta_reads_total;
  longint line_writes_total;

  // COMP_DATA is checked against the end of its line's read while a test asks for it
  bit dat_order_check;
  int dat_order_checked;
  int dat_first_rec[int];

  initial begin
    meta_writes_total = 0;
    line_reads_total  = 0;
    meta_reads_total  = 0;
    line_writes_total = 0;
    dat_order_check   = 0;
    dat_order_checked = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (tb_top.home_axi_arvalid && tb_top.axi_home_arready) begin
        line_addr_t l;
        l = tb_top.home_axi_araddr[ADDR_W-1:LINE_OFS_W];
        read_line_of_id[int'(tb_top.home_axi_arid)] = l;
        read_is_line_of_id[int'(tb_top.home_axi_arid)] = tb_top.home_axi_arlen != 8'd0;
        if (tb_top.home_axi_arlen != 8'd0) begin
          line_reads_of[l] = line_reads(l) + 1;
          line_reads_total++;
        end else begin
          meta_reads_of[l] = meta_reads(l) + 1;
          meta_reads_total++;
        end
      end
      if (tb_top.axi_home_rvalid && tb_top.home_axi_rready && tb_top.axi_home_rlast) begin
        int id;
        id = int'(tb_top.axi_home_rid);
        if (read_line_of_id.exists(id) && read_is_line_of_id[id])
          read_end_of[read_line_of_id[id]] = tb_cycle;
      end
      if (tb_top.home_axi_awvalid && tb_top.axi_home_awready) begin
        line_addr_t l;
        l = tb_top.home_axi_awaddr[ADDR_W-1:LINE_OFS_W];
        if (tb_top.home_axi_awlen == 8'd0) begin
          meta_writes_of[l] = meta_writes(l) + 1;
          meta_writes_total++;
          last_meta_line = l;
        end else begin
          line_writes_total++;
        end
      end
      if (tb_top.home_fab_snp_valid && tb_top.home_fab_snp.opcode == SNP_INV_WB &&
          int'(tb_top.home_fab_snp.tgt) < NUM_CACHE_AGENTS)
        invwb_of_line[tb_top.home_fab_snp.line_addr] = invwb_of(tb_top.home_fab_snp.line_addr) + 1;
      if (tb_top.home_fab_snp_valid && tb_top.home_fab_snp.opcode == SNP_FWD_ONCE)
        fwd_once_of[tb_top.home_fab_snp.line_addr] = fwd_once(tb_top.home_fab_snp.line_addr) + 1;
      if (tb_top.home_fab_dat_valid && tb_top.home_fab_dat.opcode == DAT_COMP_DATA) begin
        int key;
        bit first_beat;
        key = rec_key(int'(tb_top.home_fab_dat.tgt), tb_top.home_fab_dat.txn);
        first_beat = req_open.exists(key);
        if (first_beat && dat_first_rec.exists(key))
          first_beat = dat_first_rec[key] != req_open[key];
        if (first_beat) begin
          line_addr_t l;
          longint ended;
          dat_first_rec[key] = req_open[key];
          l = req_log[req_open[key]].line_addr;
          home_data_of[l] = home_data(l) + 1;
          ended = read_end_of.exists(l) ? read_end_of[l] : -1;
          if (dat_order_check) begin
            dat_order_checked++;
            if (ended < 0 || ended >= tb_cycle)
              tb_error($sformatf(
                       "md install: COMP_DATA for line %h to agent %0d left at cycle %0d, before its read returned RUSER (%0d)",
                       l,
                       tb_top.home_fab_dat.tgt,
                       tb_cycle,
                       ended
                       ));
          end
        end
      end
    end
  end

  function automatic int line_reads(line_addr_t l);
    return line_reads_of.exists(l) ? line_reads_of[l] : 0;
  endfunction

  function automatic int meta_reads(line_addr_t l);
    return meta_reads_of.exists(l) ? meta_reads_of[l] : 0;
  endfunction

  function automatic int meta_writes(line_addr_t l);
    return meta_writes_of.exists(l) ? meta_writes_of[l] : 0;
  endfunction

  function automatic int invwb_of(line_addr_t l);
    return invwb_of_line.exists(l) ? invwb_of_line[l] : 0;
  endfunction

  function automatic int fwd_once(line_addr_t l);
    return fwd_once_of.exists(l) ? fwd_once_of[l] : 0;
  endfunction

  function automatic int home_data(line_addr_t l);
    return home_data_of.exists(l) ? home_data_of[l] : 0;
  endfunction

  // Metadata words, from the coder of the MD tests
  function automatic logic [META_W-1:0] meta_word(dir_state_e state, agent_vec_t vec);
    return tb_top.u_tests.u_md.meta_encode(state, vec);
  endfunction

  function automatic agent_vec_t agents(int a, int b = -1, int c = -1);
    agent_vec_t vec;
    vec = '0;
    vec[a] = 1'b1;
    if (b >= 0) vec[b] = 1'b1;
    if (c >= 0) vec[c] = 1'b1;
    return vec;
  endfunction

  // Helpers
  int next_fill = 300;

  task automatic dir_passes(output longint count);
    logic [31:0] value;
    read_event_count(PERF_DIR_PASS, value);
    count = longint'(value);
  endtask

  task automatic event_count(perf_event_e event_id, output longint count);
    logic [31:0] value;
    read_event_count(event_id, value);
    count = longint'(value);
  endtask

  task automatic make_modified(int agent, line_addr_t l);
    int idx;
    do_req(agent, REQ_READ_UNIQUE, l, idx);
    store_now(agent, l);
  endtask

  // Install fresh lines of l's set until l's directory-cache entry has gone to memory
  task automatic write_back(line_addr_t l);
    int idx;
    int prior;
    int tries;
    prior = meta_writes(l);
    tries = 0;
    while (meta_writes(
        l
    ) == prior && tries < EVICT_TRIES) begin
      do_req(FILLER, REQ_READ_SHARED, make_md_line(md_set_of_line(l), next_fill), idx);
      next_fill++;
      tries++;
      wait_cycles(4);
    end
    tb_check(meta_writes(l) > prior, $sformatf(
             "line %h was not written back after %0d misses in its set", l, tries));
    wait_idle();
    tb_top.wait_axi_quiet();
  endtask

  function automatic bit meta_is(line_addr_t l, dir_state_e state, agent_vec_t vec);
    return meta_store.exists(l) && meta_store[l] == meta_word(state, vec);
  endfunction

  function automatic void expect_meta(line_addr_t l, dir_state_e state, agent_vec_t vec,
                                      string what);
    logic [META_W-1:0] held;
    logic [META_W-1:0] word;
    held = meta_store.exists(l) ? meta_store[l] : '0;
    word = meta_word(state, vec);
    tb_check(meta_is(l, state, vec), $sformatf(
             "%s: memory holds metadata %h for line %h, expected %s/%h (%h)",
             what,
             held,
             l,
             state.name(),
             vec,
             word
             ));
  endfunction

  // The model may see this line's holders as unknown at its next lookup
  function automatic void allow_unknown(line_addr_t l);
    wf_tb_ref_model::wf_ref_line rl;
    rl = tb_top.u_mon.model.line_of(l);
    rl.axi_error = 1'b1;
  endfunction

  function automatic void expect_broadcast(line_addr_t l, int prior, string what);
    tb_check(invwb_of(l) - prior == NUM_CACHE_AGENTS, $sformatf(
             "%s: %0d INV_WB for line %h, expected one to each of the %0d caching agents",
             what,
             invwb_of(
                 l
             ) - prior,
             l,
             NUM_CACHE_AGENTS
             ));
  endfunction

  function automatic void expect_no_broadcast(line_addr_t l, int prior, string what);
    tb_check(invwb_of(l) == prior, $sformatf(
             "%s: %0d INV_WB for line %h, expected none", what, invwb_of(l) - prior, l));
  endfunction

  function automatic void expect_passes(longint first, longint last, int count, string what);
    tb_check(last - first == longint'(count), $sformatf(
             "%s: %0d directory passes, expected %0d", what, last - first, count));
  endfunction

  function automatic void expect_reads(line_addr_t l, int line_before, int lines, int meta_before,
                                       int metas, string what);
    tb_check(line_reads(l) - line_before == lines && meta_reads(l) - meta_before == metas,
             $sformatf(
             "%s: line %h read %0d times and its metadata alone %0d times, expected %0d and %0d",
             what,
             l,
             line_reads(
                 l
             ) - line_before,
             meta_reads(
                 l
             ) - meta_before,
             lines,
             metas
             ));
  endfunction

  function automatic void expect_clean(int idx, string what);
    tb_check(idx >= 0 && !req_log[idx].poison, $sformatf("%s: data delivered poisoned", what));
  endfunction

  // One request on an idle slice, with the directory passes it took
  task automatic timed_req(int agent, req_opcode_e opcode, line_addr_t l, output int idx,
                           output longint passes);
    longint first;
    longint last;
    dir_passes(first);
    do_req(agent, opcode, l, idx);
    wait_idle();
    dir_passes(last);
    passes = last - first;
  endtask

  // Metadata S: the replay decides from the sharers in memory and writes its way
  task automatic t_meta_shared(output string reason);
    int idx;
    int reads0;
    int data0;
    longint passes;
    line_addr_t a;
    line_addr_t b;
    reason = "";
    a = make_md_line(20, 0);
    b = make_md_line(21, 0);

    do_req(3, REQ_READ_SHARED, a, idx);
    do_req(4, REQ_READ_SHARED, a, idx);
    write_back(a);
    expect_meta(a, DIR_S, agents(3, 4), "S{3, 4} written back");
    reads0 = line_reads(a);
    data0  = home_data(a);
    timed_req(5, REQ_READ_SHARED, a, idx, passes);
    expect_grant(idx, GS_S, HOME, 0, "ReadShared over S in memory");
    expect_passes(0, passes, 2, "ReadShared over S in memory");
    expect_reads(a, reads0, 1, 0, 0, "ReadShared over S in memory");
    for (int k = 3; k <= 5; k++) expect_state(k, a, GS_S, "ReadShared over S in memory");
    tb_check(home_data(a) - data0 == 1, $sformatf(
             "ReadShared over S in memory: %0d COMP_DATA for the line", home_data(a) - data0));

    // the way holds the replay's decision, so a ReadUnique hits and invalidates all three
    timed_req(6, REQ_READ_UNIQUE, a, idx, passes);
    expect_grant(idx, GS_E, HOME, 3, "ReadUnique after the replay");
    expect_passes(0, passes, 1, "ReadUnique after the replay");
    for (int k = 3; k <= 5; k++) expect_state(k, a, GS_I, "ReadUnique after the replay");

    do_req(1, REQ_READ_SHARED, b, idx);
    do_req(2, REQ_READ_SHARED, b, idx);
    write_back(b);
    expect_meta(b, DIR_S, agents(1, 2), "S{1, 2} written back");
    reads0 = line_reads(b);
    timed_req(7, REQ_READ_UNIQUE, b, idx, passes);
    expect_grant(idx, GS_E, HOME, 2, "ReadUnique over S in memory");
    expect_passes(0, passes, 2, "ReadUnique over S in memory");
    expect_reads(b, reads0, 1, 0, 0, "ReadUnique over S in memory");
    expect_state(1, b, GS_I, "ReadUnique over S in memory");
    expect_state(2, b, GS_I, "ReadUnique over S in memory");
    timed_req(8, REQ_READ_SHARED, b, idx, passes);
    expect_grant(idx, GS_S, 7, 0, "ReadShared after the ReadUnique's replay");
    expect_passes(0, passes, 1, "ReadShared after the ReadUnique's replay");
  endtask

  // Design review row 28: the owner is known only from memory, so the read is forwarded and
  // the provisional grant's data never leaves
  task automatic t_owner_dirty(output string reason);
    int idx;
    int data0;
    longint passes;
    line_addr_t a;
    line_addr_t b;
    line_addr_t c;
    line_addr_t d;
    reason = "";
    a = make_md_line(24, 0);
    b = make_md_line(25, 0);
    c = make_md_line(26, 0);
    d = make_md_line(27, 0);

    make_modified(1, a);
    write_back(a);
    expect_meta(a, DIR_E, agents(1), "A Modified in agent 1");
    data0 = home_data(a);
    timed_req(2, REQ_READ_SHARED, a, idx, passes);
    expect_grant(idx, GS_S, 1, 0, "ReadShared of a line Modified elsewhere, E(1) in memory");
    tb_check(
        home_data(a) == data0, $sformatf(
        "ReadShared of a line Modified elsewhere: %0d COMP_DATA from the home", home_data(a) - data0
        ));
    expect_passes(0, passes, 2, "ReadShared of a line Modified elsewhere");
    expect_state(1, a, GS_S, "owner after the forward");
    expect_state(2, a, GS_S, "reader after the forward");
    do_req(3, REQ_READ_SHARED, a, idx);
    expect_grant(idx, GS_S, HOME, 0, "ReadShared after the forward");

    // the same with the metadata word back while the first pass is in D1 to D3
    make_modified(8, d);
    write_back(d);
    tb_top.u_mem.read_latency_next[d] = 1;
    data0 = home_data(d);
    timed_req(9, REQ_READ_SHARED, d, idx, passes);
    expect_grant(idx, GS_S, 8, 0, "ReadShared of a Modified line, metadata back at once");
    tb_check(home_data(d) == data0, $sformatf(
             "ReadShared of a Modified line, metadata back at once: %0d COMP_DATA from the home",
             home_data(
                 d
             ) - data0
             ));

    // a clean owner
    do_req(4, REQ_READ_SHARED, b, idx);
    write_back(b);
    expect_meta(b, DIR_E, agents(4), "B Exclusive in agent 4");
    data0 = home_data(b);
    do_req(5, REQ_READ_SHARED, b, idx);
    expect_grant(idx, GS_S, 4, 0, "ReadShared of a line Exclusive elsewhere");
    tb_check(home_data(b) == data0, "ReadShared of a line Exclusive elsewhere: COMP_DATA sent");

    // a ReadUnique takes the dirty line from its owner
    make_modified(6, c);
    write_back(c);
    data0 = home_data(c);
    do_req(7, REQ_READ_UNIQUE, c, idx);
    expect_grant(idx, GS_M, 6, 0, "ReadUnique of a line Modified elsewhere");
    tb_check(home_data(c) == data0, "ReadUnique of a line Modified elsewhere: COMP_DATA sent");
    expect_state(6, c, GS_I, "owner after FwdUnique");
  endtask

  // An uncorrectable metadata word: every caching agent is asked, then the usual grant
  task automatic t_meta_ue(output string reason);
    int idx;
    int prior;
    int reads0;
    longint passes;
    line_addr_t a;
    line_addr_t f;
    line_addr_t g;
    reason = "";
    a = make_md_line(30, 0);
    f = make_md_line(31, 0);
    g = make_md_line(32, 0);

    make_modified(1, a);
    write_back(a);
    expect_meta(a, DIR_E, agents(1), "A Modified in agent 1");
    meta_store[a] ^= 24'h000011;
    allow_unknown(a);
    prior = invwb_of(a);
    timed_req(2, REQ_READ_SHARED, a, idx, passes);
    expect_broadcast(a, prior, "uncorrectable metadata of a line Modified elsewhere");
    expect_grant(idx, GS_E, HOME, 0, "uncorrectable metadata of a line Modified elsewhere");
    expect_state(1, a, GS_I, "old owner after the broadcast");

    // a line never written: the word of state I with two bits flipped
    meta_store[f] = meta_word(DIR_I, '0) ^ 24'h000300;
    allow_unknown(f);
    prior  = invwb_of(f);
    reads0 = line_reads(f);
    timed_req(3, REQ_READ_UNIQUE, f, idx, passes);
    expect_broadcast(f, prior, "uncorrectable metadata of a line never written");
    expect_grant(idx, GS_E, HOME, 0, "uncorrectable metadata of a line never written");
    expect_passes(0, passes, 2, "uncorrectable metadata of a line never written");
    expect_reads(f, reads0, 2, 0, 0, "uncorrectable metadata of a line never written");
    expect_clean(idx, "uncorrectable metadata of a line never written");

    // one bit flipped is corrected, and the line is served as in I
    meta_store[g] = meta_word(DIR_I, '0) ^ 24'h000004;
    prior = invwb_of(g);
    timed_req(4, REQ_READ_SHARED, g, idx, passes);
    expect_no_broadcast(g, prior, "corrected metadata of a line never written");
    expect_grant(idx, GS_E, HOME, 0, "corrected metadata of a line never written");
    expect_passes(0, passes, 2, "corrected metadata of a line never written");

    wait_cycles(10);
    expect_count(ERR_META, 2, "uncorrectable metadata");
    expect_count(ERR_DIR_CE, 1, "corrected metadata");
    expect_count(ERR_AXI_RD, 0, "metadata errors");
  endtask

  // RRESP errors on the read that supplies the state: the broadcast flow, and memory read again
  task automatic t_read_error(output string reason);
    int idx;
    int prior;
    int reads0;
    longint passes;
    line_addr_t a;
    line_addr_t f;
    line_addr_t g;
    reason = "";
    a = make_md_line(34, 0);
    f = make_md_line(35, 0);
    g = make_md_line(36, 0);

    // the dirty answer to the broadcast serves the reader, unpoisoned
    make_modified(1, a);
    write_back(a);
    tb_top.u_mem.rerr_lines[a] = 1;
    prior = invwb_of(a);
    timed_req(2, REQ_READ_SHARED, a, idx, passes);
    expect_broadcast(a, prior, "read error on a line Modified elsewhere");
    expect_grant(idx, GS_E, HOME, 0, "read error on a line Modified elsewhere");
    expect_clean(idx, "read error on a line Modified elsewhere");
    expect_state(1, a, GS_I, "old owner after the broadcast");

    // an error on the second beat only, and on both: no dirty answer, so memory is read again
    tb_top.u_mem.rerr_beats[f] = 2'b10;
    prior = invwb_of(f);
    reads0 = line_reads(f);
    timed_req(3, REQ_READ_SHARED, f, idx, passes);
    expect_broadcast(f, prior, "read error on beat 1 of a line never written");
    expect_grant(idx, GS_E, HOME, 0, "read error on beat 1 of a line never written");
    expect_passes(0, passes, 2, "read error on beat 1 of a line never written");
    expect_reads(f, reads0, 2, 0, 0, "read error on beat 1 of a line never written");
    expect_clean(idx, "read error on beat 1 of a line never written");

    tb_top.u_mem.rerr_lines[g] = 1;
    prior = invwb_of(g);
    reads0 = line_reads(g);
    timed_req(4, REQ_READ_UNIQUE, g, idx, passes);
    expect_broadcast(g, prior, "read error on a ReadUnique of a line never written");
    expect_grant(idx, GS_E, HOME, 0, "read error on a ReadUnique of a line never written");
    expect_reads(g, reads0, 2, 0, 0, "read error on a ReadUnique of a line never written");
    expect_clean(idx, "read error on a ReadUnique of a line never written");

    wait_cycles(10);
    expect_count(ERR_AXI_RD, 3, "read errors on state-supplying reads");
    expect_count(ERR_META, 3, "read errors on state-supplying reads");
  endtask

  // Metadata back while the first pass is still in D1 to D3, and just after
  task automatic t_early_meta(output string reason);
    int idx;
    int reads0;
    longint passes;
    line_addr_t l;
    reason = "";
    dat_order_check = 1;
    for (int lat = 0; lat <= 8; lat++) begin
      l = make_md_line(40 + lat, 0);
      tb_top.u_mem.read_latency_next[l] = lat;
      reads0 = line_reads(l);
      timed_req(lat, (lat % 2 == 0) ? REQ_READ_SHARED : REQ_READ_UNIQUE, l, idx, passes);
      expect_grant(idx, GS_E, HOME, 0, $sformatf("miss with %0d-cycle memory", lat));
      expect_passes(0, passes, 1, $sformatf("miss with %0d-cycle memory", lat));
      expect_reads(l, reads0, 1, 0, 0, $sformatf("miss with %0d-cycle memory", lat));
    end

    // S and E in memory, back as early: the replay still decides
    l = make_md_line(50, 0);
    do_req(11, REQ_READ_SHARED, l, idx);
    do_req(12, REQ_READ_SHARED, l, idx);
    write_back(l);
    tb_top.u_mem.read_latency_next[l] = 1;
    timed_req(13, REQ_READ_SHARED, l, idx, passes);
    expect_grant(idx, GS_S, HOME, 0, "S in memory, 1-cycle memory");
    expect_passes(0, passes, 2, "S in memory, 1-cycle memory");

    l = make_md_line(51, 0);
    do_req(11, REQ_READ_SHARED, l, idx);
    write_back(l);
    tb_top.u_mem.read_latency_next[l] = 2;
    timed_req(12, REQ_READ_UNIQUE, l, idx, passes);
    expect_grant(idx, GS_E, 11, 0, "E in memory, 2-cycle memory");
    expect_passes(0, passes, 2, "E in memory, 2-cycle memory");
    dat_order_check = 0;
    tb_check(dat_order_checked >= 9, $sformatf(
             "early metadata: only %0d COMP_DATA checked against their reads", dat_order_checked));
  endtask

  // Every way of the set busy at the first pass: the miss waits without installing, its replay
  // parks, and it decides when a way frees, with the read it had from the start
  task automatic t_all_busy(output string reason);
    int idx;
    int first;
    int miss;
    int reads0;
    int metas0;
    int set;
    longint first_free;
    longint passes0;
    longint passes1;
    longint parks0;
    longint parks1;
    line_addr_t l;
    line_addr_t shared_line;
    reason = "";
    for (int round = 0; round < 2; round++) begin
      set = 60 + round;
      shared_line = make_md_line(set, 50);
      if (round == 1) begin
        do_req(1, REQ_READ_SHARED, shared_line, idx);
        do_req(2, REQ_READ_SHARED, shared_line, idx);
        write_back(shared_line);
      end

      // eight misses in a row take all eight ways, then each way gets a held CompAck
      for (int k = 0; k < MD_CACHE_WAYS; k++) do_req(k, REQ_READ_UNIQUE, make_md_line(set, k), idx);
      wait_idle();
      first = req_log.size();
      for (int k = 0; k < MD_CACHE_WAYS; k++) begin
        fab_hold_next[8+k][CH_RSP] += BUSY_HOLD + 20 * k;
        push_req(8 + k, REQ_READ_SHARED, make_md_line(set, k), tb_cycle);
      end
      wait_cycles(120);

      l = (round == 0) ? make_md_line(set, 51) : shared_line;
      reads0 = line_reads(l);
      metas0 = meta_reads(l);
      dir_passes(passes0);
      event_count(PERF_DIR_PARK, parks0);
      push_req(FILLER, REQ_READ_SHARED, l, tb_cycle);
      wait_idle();
      dir_passes(passes1);
      event_count(PERF_DIR_PARK, parks1);
      miss = last_rec(FILLER, l, REQ_READ_SHARED, first);
      first_free = -1;
      for (int i = first; i < first + MD_CACHE_WAYS; i++)
      if (first_free < 0 || req_log[i].complete_cycle + BUSY_HOLD - 5 < first_free)
        first_free = req_log[i].complete_cycle + BUSY_HOLD - 5;
      if (round == 0) expect_rec(miss, GS_E, HOME, 0, "miss in a set of busy ways");
      else expect_rec(miss, GS_S, HOME, 0, "miss in a set of busy ways, S in memory");
      if (miss >= 0)
        tb_check(req_log[miss].commit_cycle > first_free, $sformatf(
                 "miss in a set of busy ways committed at %0d, before the first way freed at %0d",
                 req_log[miss].commit_cycle,
                 first_free
                 ));
      tb_check(parks1 > parks0, "miss in a set of busy ways: DIR_PARK did not count");
      expect_passes(passes0, passes1, 3, "miss in a set of busy ways");
      expect_reads(l, reads0, 1, metas0, 0, "miss in a set of busy ways");
    end
  endtask

  // A degraded set: a miss in it installs nothing provisionally and asks every caching agent
  task automatic t_degraded(output string reason);
    int idx;
    int prior;
    int set;
    line_addr_t a;
    line_addr_t c;
    line_addr_t d;
    line_addr_t e;
    reason = "";
    set = 75;
    a = make_md_line(set, 1);
    c = make_md_line(set, 2);
    d = make_md_line(set, 3);
    e = make_md_line(set, 4);
    make_modified(7, e);
    write_back(e);
    make_modified(1, a);
    make_modified(9, c);
    wait_cycles(20);

    // the ReadShared of C writes the row with the error in C's entry, and A's lookup finds it
    reg_write(REG_INJECT, 32'h2);
    do_req(12, REQ_READ_SHARED, c, idx);
    expect_grant(idx, GS_S, 9, 0, "lookup that writes the error");
    do_req(5, REQ_READ_SHARED, a, idx);
    expect_grant(idx, GS_S, 1, 0, "hit beside the bad entry");
    wait_idle();

    // a line never written: asked of everyone, then granted from memory
    prior = invwb_of(d);
    do_req(6, REQ_READ_SHARED, d, idx);
    expect_broadcast(d, prior, "miss of a fresh line in a degraded set");
    expect_grant(idx, GS_E, HOME, 0, "miss of a fresh line in a degraded set");
    expect_clean(idx, "miss of a fresh line in a degraded set");

    // E(7) in memory: the broadcast finds the dirty owner
    prior = invwb_of(e);
    do_req(8, REQ_READ_SHARED, e, idx);
    expect_broadcast(e, prior, "miss of a line Modified elsewhere in a degraded set");
    expect_grant(idx, GS_E, HOME, 0, "miss of a line Modified elsewhere in a degraded set");
    expect_state(7, e, GS_I, "old owner after the broadcast");
    wait_idle();
    wait_cycles(10);
    expect_count(ERR_DIR_UE, 1, "degraded set");
    expect_count(ERR_META, 0, "degraded set");
  endtask

  // An I/O read decides from the metadata in one pass and installs nothing when it says I
  task automatic t_io_read(output string reason);
    int idx;
    int reads0;
    int data0;
    int set;
    longint passes;
    longint evicts0;
    longint evicts1;
    longint hits0;
    longint hits1;
    longint misses0;
    longint misses1;
    longint written0;
    line_addr_t f;
    line_addr_t g;
    line_addr_t h;
    reason = "";
    set = 80;

    // the set full of dirty entries, so any install writes one back
    for (int k = 0; k < MD_CACHE_WAYS; k++)
      push_req(k, REQ_READ_SHARED, make_md_line(set, k), tb_cycle);
    wait_idle();
    tb_top.wait_axi_quiet();

    f = make_md_line(set, 50);
    reads0 = line_reads(f);
    written0 = meta_writes_total;
    event_count(PERF_EVICT, evicts0);
    timed_req(IO0, REQ_IO_READ, f, idx, passes);
    tb_top.wait_axi_quiet();
    event_count(PERF_EVICT, evicts1);
    tb_check(home_data(f) == 1, $sformatf(
             "I/O read of a line in I: %0d COMP_DATA from the home", home_data(f)));
    expect_passes(0, passes, 1, "I/O read of a line in I");
    expect_reads(f, reads0, 1, 0, 0, "I/O read of a line in I");
    tb_check(meta_writes_total == written0 && evicts1 == evicts0, $sformatf(
             "I/O read of a line in I: %0d metadata writes and %0d EVICT events, expected none",
             meta_writes_total - written0,
             evicts1 - evicts0
             ));

    // nothing was installed: the next read of the line misses and writes an entry back
    event_count(PERF_DIR_HIT, hits0);
    event_count(PERF_DIR_MISS, misses0);
    written0 = meta_writes_total;
    do_req(3, REQ_READ_SHARED, f, idx);
    wait_idle();
    tb_top.wait_axi_quiet();
    event_count(PERF_DIR_HIT, hits1);
    event_count(PERF_DIR_MISS, misses1);
    expect_grant(idx, GS_E, HOME, 0, "ReadShared after the I/O read");
    tb_check(hits1 == hits0 && misses1 == misses0 + 1, $sformatf(
             "ReadShared after the I/O read: %0d hits and %0d misses, expected one miss",
             hits1 - hits0,
             misses1 - misses0
             ));
    tb_check(meta_writes_total == written0 + 1, $sformatf(
             "ReadShared after the I/O read: %0d metadata writes, expected one for its victim",
             meta_writes_total - written0
             ));

    // the owner known only from memory is asked with FwdOnce, sharers leave memory to serve
    g = make_md_line(81, 0);
    make_modified(4, g);
    write_back(g);
    data0 = home_data(g);
    timed_req(IO1, REQ_IO_READ, g, idx, passes);
    tb_check(fwd_once(g) == 1 && home_data(g) == data0, $sformatf(
             "I/O read of a line Modified elsewhere, E(4) in memory: %0d FWD_ONCE, %0d COMP_DATA from the home",
             fwd_once(
                 g
             ),
             home_data(
                 g
             ) - data0
             ));
    expect_passes(0, passes, 2, "I/O read of a line Modified elsewhere");
    expect_state(4, g, GS_M, "owner after FwdOnce");

    h = make_md_line(82, 0);
    do_req(5, REQ_READ_SHARED, h, idx);
    do_req(6, REQ_READ_SHARED, h, idx);
    write_back(h);
    data0 = home_data(h);
    timed_req(IO0, REQ_IO_READ, h, idx, passes);
    tb_check(fwd_once(h) == 0 && home_data(h) == data0 + 1, $sformatf(
             "I/O read of a line in S{5, 6}: %0d FWD_ONCE, %0d COMP_DATA from the home",
             fwd_once(
                 h
             ),
             home_data(
                 h
             ) - data0
             ));
    expect_state(5, h, GS_S, "sharer after the I/O read");
  endtask

  // Fresh-line reads: one directory pass each, and the data never before its read's RUSER
  task automatic t_stream(output string reason);
    int first;
    int bad_reads;
    int written;
    longint passes0;
    longint passes1;
    longint written0;
    line_addr_t stream[$];
    line_addr_t l;
    reason = "";
    dat_order_check = 1;

    // uncached lines, one per set
    for (int j = 0; j < STREAM_LINES; j++) begin
      l = make_md_line(256 + j, 5);
      stream.push_back(l);
      if (j % 8 == 0) tb_top.u_mem.r_gap_next[l] = STREAM_GAP;
    end
    dir_passes(passes0);
    first = req_log.size();
    // one line every three cycles, below what R carries, so no read waits for a read slot and
    // misses its provisional install
    foreach (stream[j])
      push_req(j % NUM_CACHE_AGENTS, (j % 3 == 0) ? REQ_READ_UNIQUE : REQ_READ_SHARED, stream[j],
               tb_cycle + 3 * j);
    wait_idle();
    dir_passes(passes1);
    expect_passes(passes0, passes1, STREAM_LINES, "stream of uncached lines");
    bad_reads = 0;
    foreach (stream[j]) if (line_reads(stream[j]) != 1 || meta_reads(stream[j]) != 0) bad_reads++;
    tb_check(bad_reads == 0, $sformatf(
             "stream of uncached lines: %0d lines not read exactly once", bad_reads));
    for (int i = first; i < req_log.size(); i++)
      expect_rec(i, GS_E, HOME, 0, "stream of uncached lines");

    // sets full of dirty entries: every miss writes one back and still takes one pass
    for (int s = 0; s < STREAM_FULL_SETS; s++)
      for (int k = 0; k < MD_CACHE_WAYS; k++)
        push_req((s + k) % NUM_CACHE_AGENTS, REQ_READ_SHARED, make_md_line(100 + s, 10 + k),
                 tb_cycle);
    wait_idle();
    tb_top.wait_axi_quiet();
    stream.delete();
    for (int j = 0; j < 2 * STREAM_FULL_SETS; j++) begin
      l = make_md_line(100 + j % STREAM_FULL_SETS, 30 + j / STREAM_FULL_SETS);
      stream.push_back(l);
      if (j % 4 == 1) tb_top.u_mem.r_gap_next[l] = STREAM_GAP;
    end
    dir_passes(passes0);
    written0 = meta_writes_total;
    first = req_log.size();
    foreach (stream[j]) push_req((j + 5) % NUM_CACHE_AGENTS, REQ_READ_SHARED, stream[j], tb_cycle);
    wait_idle();
    tb_top.wait_axi_quiet();
    dir_passes(passes1);
    written = int'(meta_writes_total - written0);
    expect_passes(passes0, passes1, stream.size(), "stream into sets of dirty entries");
    tb_check(written == stream.size(), $sformatf(
             "stream into sets of dirty entries: %0d metadata writebacks for %0d installs",
             written,
             stream.size()
             ));
    for (int i = first; i < req_log.size(); i++)
      expect_rec(i, GS_E, HOME, 0, "stream into sets of dirty entries");
    dat_order_check = 0;
    $display("md_prov_stream: %0d COMP_DATA checked against their reads", dat_order_checked);
    tb_check(dat_order_checked >= STREAM_LINES + stream.size(), $sformatf(
             "stream: only %0d COMP_DATA checked against their reads", dat_order_checked));
  endtask

  // A's reader installs provisionally while its read carries a word from before A's writeback.
  // D0 takes a lookup only while four writeback entries are free, so 60 writebacks are held
  // waiting for B, and each further writeback stalls D0 until one B is let through.
  task automatic wait_meta_write(line_addr_t l, int count, int limit, string what);
    int waited;
    waited = 0;
    while (meta_writes(
        l
    ) < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    tb_check(meta_writes(l) >= count, $sformatf(
             "stale metadata set-up: %s, line %h written back %0d times", what, l, meta_writes(l)));
  endtask

  task automatic t_stale(output string reason);
    int idx;
    int first;
    int waited;
    int granted;
    int reader;
    int reads0;
    int data0;
    longint read_cycle;
    longint written0;
    longint passes0;
    longint passes1;
    line_addr_t a;
    line_addr_t x;
    line_addr_t y;
    line_addr_t held_line;
    reason = "";
    a = make_md_line(STALE_SET, 0);
    x = make_md_line(STALE_SET, 20);
    y = make_md_line(STALE_FILL_SET, 40);

    // A Modified in agent 1, the other seven ways owned by agent 0
    make_modified(1, a);
    for (int k = 1; k < MD_CACHE_WAYS; k++)
      push_req(0, REQ_READ_UNIQUE, make_md_line(STALE_SET, k), tb_cycle);
    wait_idle();

    // 60 writebacks of other sets held for B
    tb_top.u_mem.b_hold_meta = 1;
    for (int s = 0; s < 8; s++)
      for (int k = 0; k < MD_CACHE_WAYS; k++)
        push_req(12 + s % 4, REQ_READ_UNIQUE, make_md_line(STALE_FILL_SET + s, k), tb_cycle);
    wait_idle();
    written0 = meta_writes_total;
    for (int i = 0; i < STALE_HELD; i++)
      push_req(12 + i % 4, REQ_READ_SHARED, make_md_line(STALE_FILL_SET + i % 8, 8 + i / 8),
               tb_cycle);
    wait_idle();
    wait_cycles(20);
    tb_check(
        tb_top.u_mem.held_b_count() == STALE_HELD && meta_writes_total - written0 == STALE_HELD,
        $sformatf(
        "stale metadata set-up: %0d metadata writes, %0d wait for B, expected %0d",
        meta_writes_total - written0,
        tb_top.u_mem.held_b_count(),
        STALE_HELD
        ));

    // the seven other ways busy, so only A's way can be taken
    first = req_log.size();
    for (int k = 1; k < MD_CACHE_WAYS; k++) begin
      fab_hold_next[3+k][CH_RSP] += STALE_BUSY_HOLD;
      push_req(3 + k, REQ_READ_SHARED, make_md_line(STALE_SET, k), tb_cycle);
    end
    waited  = 0;
    granted = 0;
    while (waited < 200 && granted < MD_CACHE_WAYS - 1) begin
      @(posedge clk);
      waited++;
      granted = 0;
      for (int i = first; i < req_log.size(); i++) if (req_log[i].done) granted++;
    end
    tb_check(granted == MD_CACHE_WAYS - 1, $sformatf(
             "stale metadata set-up: %0d of %0d reads that keep the ways busy granted",
             granted,
             MD_CACHE_WAYS - 1
             ));

    // a 61st writeback stalls D0
    tb_top.u_mem.read_latency_next[y] = 10;
    push_req(14, REQ_READ_SHARED, y, tb_cycle);
    waited = 0;
    while (meta_writes_total < written0 + STALE_HELD + 1 && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    tb_check(meta_writes_total == written0 + STALE_HELD + 1,
             "stale metadata set-up: the miss that fills the writeback queue wrote nothing back");
    held_line = last_meta_line;
    wait_cycles(10);
    dir_passes(passes0);

    // X, then A's reader, allocated with their reads issued while D0 stalls
    tb_top.u_mem.read_latency_next[x] = 10;
    push_req(11, REQ_READ_SHARED, x, tb_cycle);
    wait_cycles(5);
    tb_top.u_mem.read_latency_next[a] = STALE_READ_LATENCY;
    reads0 = line_reads(a);
    data0 = home_data(a);
    reader = req_log.size();
    push_req(2, REQ_READ_SHARED, a, tb_cycle);
    waited = 0;
    while (line_reads(
        a
    ) == reads0 && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    read_cycle = tb_cycle;
    wait_cycles(20);
    dir_passes(passes1);
    tb_check(line_reads(a) == reads0 + 1,
             "stale metadata: A's reader sent no line read at allocation");
    expect_passes(passes0, passes1, 0, "stale metadata set-up, D0 stalled");

    // one B: X installs into A's way, and A's writeback stalls D0 again
    tb_top.u_mem.release_b(held_line);
    wait_meta_write(a, 1, 200, "X's install did not write A's entry back");
    tb_check(read_end_of[a] < read_cycle,
             "stale metadata set-up: A's read ended before its writeback");

    // X completes, then A's B: A's first pass finds no state and installs in X's way
    wait_cycles(60);
    tb_check(req_log.size() > reader && !req_log[reader].done,
             "stale metadata set-up: A's reader was served before its first pass");
    tb_top.u_mem.release_b(a);
    wait_meta_write(x, 1, 200, "A's reader installed nothing at its first pass");
    tb_check(read_end_of[a] < read_cycle,
             "stale metadata set-up: A's read ended before its first pass");
    tb_top.u_mem.release_all_b();

    // the word from before the writeback says I, and only the metadata read names the owner
    waited = 0;
    while (!req_log[reader].done && waited < 4 * STALE_READ_LATENCY) begin
      @(posedge clk);
      waited++;
    end
    expect_rec(reader, GS_S, 1, 0, "ReadShared whose read carried stale metadata");
    tb_check(home_data(a) == data0, $sformatf(
             "ReadShared whose read carried stale metadata: %0d COMP_DATA from the home",
             home_data(
                 a
             ) - data0
             ));
    expect_reads(a, reads0, 1, 0, 1, "ReadShared whose read carried stale metadata");
    expect_state(1, a, GS_S, "owner after the stale metadata");
    expect_state(2, a, GS_S, "reader after the stale metadata");
    wait_idle();
  endtask

  // The speculative read not yet taken by the memory interface at the first pass: no
  // provisional install, and the line still read once
  task automatic t_read_not_taken(output string reason);
    int idx;
    int waited;
    longint passes0;
    longint passes1;
    longint misses0;
    longint misses1;
    line_addr_t l;
    reason = "";
    for (int j = 0; j < READ_SLOTS; j++) begin
      l = make_md_line(300 + j % 64, j / 64);
      tb_top.u_mem.read_latency_next[l] = SLOTS_READ_LATENCY;
      push_req(j % NUM_CACHE_AGENTS, REQ_READ_SHARED, l, tb_cycle);
    end
    waited = 0;
    while (tb_top.u_mem.reads_open < READ_SLOTS && waited < 300) begin
      @(posedge clk);
      waited++;
    end
    tb_check(
        tb_top.u_mem.reads_open == READ_SLOTS, $sformatf(
        "read not taken set-up: %0d reads open, expected %0d", tb_top.u_mem.reads_open, READ_SLOTS
        ));
    wait_cycles(20);

    l = make_md_line(400, 0);
    dir_passes(passes0);
    event_count(PERF_DIR_MISS, misses0);
    do_req(5, REQ_READ_SHARED, l, idx);
    wait_idle();
    dir_passes(passes1);
    event_count(PERF_DIR_MISS, misses1);
    expect_grant(idx, GS_E, HOME, 0, "ReadShared whose read the memory interface had not taken");
    expect_passes(passes0, passes1, 2, "ReadShared whose read the memory interface had not taken");
    expect_reads(l, 0, 1, 0, 0, "ReadShared whose read the memory interface had not taken");
    // the 64 installs counted their misses at their provisional passes, before the window
    tb_check(misses1 - misses0 == 1, $sformatf(
             "read not taken: %0d DIR_MISS counted in the window, expected the one miss",
             misses1 - misses0
             ));
  endtask

  // Stimulus of the thrashing test, fed cycle by cycle so that the agents' queues never hold a
  // read behind a Victim that is not due yet
  bit thrash_feeding = 0;
  line_addr_t thrash_victims[$];
  int thrash_owner[line_addr_t];
  int thrash_next_victim;
  int thrash_next_read;
  longint thrash_start;

  always @(posedge clk) begin
    if (rst_n && thrash_feeding) begin
      if (tb_cycle >= thrash_start && (tb_cycle - thrash_start) % 2 == 0 &&
          thrash_next_victim < thrash_victims.size()) begin
        push_cmd(thrash_owner[thrash_victims[thrash_next_victim]], CMD_EVICT,
                 thrash_victims[thrash_next_victim], tb_cycle);
        thrash_next_victim++;
      end
      for (int a = 0; a < NUM_CACHE_AGENTS; a++)
      if (agent_cmd_q[a].size() == 0 &&
            agent_outstanding[a] - agent_victims_open[a] < THRASH_READS_PER_AGENT) begin
        push_req(a, REQ_READ_SHARED, make_md_line(
                 THRASH_SET0 + thrash_next_read % THRASH_SETS, 32 + thrash_next_read / THRASH_SETS),
                 tb_cycle);
        thrash_next_read++;
      end
    end
  end

  // Measures of one stream over its window
  typedef struct {
    int     first_rec;
    int     next_victim;
    int     reads_asked_min;
    int     victims_in;
    longint window_start;
    longint window_end;
    longint active_sum;
    int     active_max;
    longint passes;
    longint line_reads;
    longint meta_reads;
    longint line_writes;
    longint meta_writes;
    real    r_busy;
    real    w_busy;
    real    bound;
  } thrash_window_t;

  // In MD, once the fills are sent, every victim line's entry must have been written back
  task automatic thrash_written_back(string name, line_addr_t victims[$],
                                     int owner_of[line_addr_t]);
    int written_back;

    wait_idle();
    tb_top.wait_axi_quiet();
    written_back = 0;
    foreach (victims[i])
    if (meta_is(victims[i], DIR_E, agents(owner_of[victims[i]]))) written_back++;
    $display("MEASURE %s %0d of %0d victim lines written back before the stream", name,
             written_back, victims.size());
    tb_check(written_back == victims.size(), $sformatf(
             "%s: only %0d of %0d victim lines had their entries written back",
             name,
             written_back,
             victims.size()
             ));
  endtask

  // Victims one every two cycles beside each agent's reads of fresh lines, measured over
  // THRASH_WINDOW cycles after THRASH_SETTLE. DIR_PASS is read over APB, which takes cycles and
  // so moves the window, and only the tests that report it ask for it.
  task automatic thrash_stream(line_addr_t victims[$], int owner_of[line_addr_t],
                               bit count_passes, output thrash_window_t m);
    longint passes0;
    longint passes1;
    longint line_reads0;
    longint meta_reads0;
    longint line_writes0;
    longint meta_writes0;

    m.first_rec = req_log.size();
    thrash_victims = victims;
    thrash_owner = owner_of;
    thrash_next_victim = 0;
    thrash_next_read = 0;
    thrash_start = tb_cycle + THRASH_LEAD;
    thrash_feeding = 1;

    while (tb_cycle < thrash_start + THRASH_SETTLE) @(posedge clk);
    if (count_passes) dir_passes(passes0);
    m.window_start = tb_cycle;
    line_reads0 = line_reads_total;
    meta_reads0 = meta_reads_total;
    line_writes0 = line_writes_total;
    meta_writes0 = meta_writes_total;
    m.reads_asked_min = 1000;
    m.active_sum = 0;
    m.active_max = 0;
    tb_top.u_bw_counters.clear();
    tb_top.u_bw_counters.counting = 1;
    for (int c = 0; c < THRASH_WINDOW; c++) begin
      int asked;
      int active;
      @(posedge clk);
      asked = 0;
      for (int a = 0; a < NUM_CACHE_AGENTS; a++)
      asked += agent_outstanding[a] - agent_victims_open[a];
      if (asked < m.reads_asked_min) m.reads_asked_min = asked;
      active = 0;
      for (int i = 0; i < TRK_ENTRIES; i++) if (tb_top.u_dut.u_tracker.ent_valid[i]) active++;
      m.active_sum += active;
      if (active > m.active_max) m.active_max = active;
    end
    tb_top.u_bw_counters.counting = 0;
    m.window_end = tb_cycle;
    m.victims_in = int'(tb_top.u_bw_counters.req_accepted[CLS_VICTIM]);
    m.line_reads = line_reads_total - line_reads0;
    m.meta_reads = meta_reads_total - meta_reads0;
    m.line_writes = line_writes_total - line_writes0;
    m.meta_writes = meta_writes_total - meta_writes0;
    m.passes = 0;
    if (count_passes) begin
      dir_passes(passes1);
      m.passes = passes1 - passes0;
    end
    thrash_feeding = 0;
    m.next_victim = thrash_next_victim;

    m.r_busy = real'(tb_top.u_bw_counters.r_beats) / real'(THRASH_WINDOW);
    m.w_busy = real'(tb_top.u_bw_counters.w_beats) / real'(THRASH_WINDOW);
    m.bound = (m.r_busy > m.w_busy) ? m.r_busy : m.w_busy;
  endtask

  // Line, metadata and AXI rates of the window
  function automatic void thrash_rate_report(string name, thrash_window_t m);
    $display(
        "MEASURE %s %0.3f lines read and %0.3f lines written per cycle, %0.3f directory passes (DIR_PASS) per cycle over %0d cycles",
        name, real'(m.line_reads) / real'(THRASH_WINDOW),
        real'(m.line_writes) / real'(THRASH_WINDOW),
        real'(m.passes) / real'(m.window_end - m.window_start), THRASH_WINDOW);
    $display(
        "MEASURE %s %0.3f metadata-only reads and %0.3f metadata-only writes per cycle, %0d Victims accepted",
        name, real'(m.meta_reads) / real'(THRASH_WINDOW),
        real'(m.meta_writes) / real'(THRASH_WINDOW), m.victims_in);
    $display(
        "MEASURE %s AXI occupancy: AR %0.3f, R %0.3f, AW %0.3f, W %0.3f, B %0.3f per cycle, busier of R and W %0.1f%% (target 95%%)",
        name, real'(tb_top.u_bw_counters.ar_fires) / real'(THRASH_WINDOW), m.r_busy,
        real'(tb_top.u_bw_counters.aw_fires) / real'(THRASH_WINDOW), m.w_busy,
        real'(tb_top.u_bw_counters.b_fires) / real'(THRASH_WINDOW), 100.0 * m.bound);
  endfunction

  // The stimulus must offer more than AXI carries, or the figures say nothing about the slice
  function automatic void thrash_offer_check(string name, thrash_window_t m);
    tb_check(m.next_victim >= (THRASH_SETTLE + THRASH_WINDOW) / 2, $sformatf(
             "%s: only %0d Victims offered by the end of the window", name, m.next_victim));
    tb_check(
        m.reads_asked_min >= THRASH_READS_ASKED_MIN, $sformatf(
        "%s: the agents asked for only %0d reads at one point of the window", name,
        m.reads_asked_min));
  endfunction

  // The busier of AXI R and W against the 95% target
  function automatic bit thrash_target_met(string name, thrash_window_t m);
    tb_check(m.bound >= 0.95, $sformatf(
             "%s missed: AXI R %0.1f%%, W %0.1f%% busy", name, 100.0 * m.r_busy,
             100.0 * m.w_busy));
    return m.bound >= 0.95;
  endfunction

  // Every request of the stream completes, and none is retried twice
  task automatic thrash_retry_check(string name, thrash_window_t m);
    int not_done;
    int retried_twice;
    int first_sent;
    int first_sent_retried;

    wait_idle();
    tb_top.wait_axi_quiet();
    not_done = 0;
    retried_twice = 0;
    first_sent = 0;
    first_sent_retried = 0;
    for (int i = m.first_rec; i < req_log.size(); i++) begin
      if (!req_log[i].done) not_done++;
      if (req_log[i].retries > 1) begin
        if (retried_twice == 0)
          tb_error($sformatf(
                   "%s: agent %0d %s line %h retried %0d times",
                   name,
                   req_log[i].agent,
                   req_log[i].opcode.name(),
                   req_log[i].line_addr,
                   req_log[i].retries
                   ));
        retried_twice++;
      end
      if (req_log[i].first_send_cycle > m.window_start &&
          req_log[i].first_send_cycle <= m.window_end && req_log[i].done) begin
        first_sent++;
        if (req_log[i].retries != 0) first_sent_retried++;
      end
    end
    $display("MEASURE %s %0d of %0d requests first sent in the window were retried", name,
             first_sent_retried, first_sent);
    tb_check(not_done == 0, $sformatf(
             "%s: %0d requests of the stream never completed", name, not_done));
    tb_check(retried_twice == 0, $sformatf(
             "%s: %0d requests retried more than once", name, retried_twice));
  endtask

  // Reads of fresh lines beside dirty Victims of lines whose directory-cache entries were
  // evicted long ago, at more than the slice can take. In MD each line also costs a metadata-only
  // write when an install evicts its entry and a metadata-only read when its Victim misses, so
  // AXI bounds the rate. The busier of R and W must be 95% busy.
  task automatic t_thrash_rate(string name, output string reason);
    line_addr_t victims[$];
    int owner_of[line_addr_t];
    thrash_window_t m;
    reason = "";

    // victim lines Modified, eight to a set
    for (int s = 0; s < THRASH_SETS; s++)
      for (int k = 0; k < MD_CACHE_WAYS; k++) begin
        line_addr_t l;
        int a;
        l = make_md_line(THRASH_SET0 + s, k);
        a = (s * MD_CACHE_WAYS + k) % NUM_CACHE_AGENTS;
        victims.push_back(l);
        owner_of[l] = a;
        push_req(a, REQ_READ_UNIQUE, l, tb_cycle);
        push_cmd(a, CMD_STORE, l, tb_cycle);
      end
    wait_idle();

    // MD: eight misses in each set evict every victim line's entry and leave dirty entries.
    // SF has no cache of the directory, so it skips them.
    if (tb_variant_md != 0) begin
      for (int s = 0; s < THRASH_SETS; s++)
      for (int k = 0; k < MD_CACHE_WAYS; k++)
      push_req((s + k + 3) % NUM_CACHE_AGENTS, REQ_READ_SHARED, make_md_line(THRASH_SET0 + s, 16 + k
               ), tb_cycle);
      thrash_written_back(name, victims, owner_of);
    end
    tb_top.wait_axi_quiet();

    thrash_stream(victims, owner_of, 1, m);
    thrash_rate_report(name, m);
    tb_top.u_bw_counters.report(name);

    thrash_offer_check(name, m);
    if (tb_variant_md != 0) begin
      tb_check(m.meta_reads * 10 >= longint'(m.victims_in) * 9, $sformatf(
               "%s: %0d metadata-only reads for %0d Victims, the Victims hit the cache",
               name,
               m.meta_reads,
               m.victims_in
               ));
      tb_check(m.meta_writes * 10 >= m.line_reads * 9, $sformatf(
               "%s: %0d metadata writebacks for %0d line reads, the installs found clean ways",
               name,
               m.meta_writes,
               m.line_reads
               ));
    end
    if (!thrash_target_met(name, m))
      reason = $sformatf(
          "target missed: AXI R %0.1f%% and W %0.1f%% busy, target 95%%",
          100.0 * m.r_busy,
          100.0 * m.w_busy
      );
    // a missed target skips the end-of-test wait, and writebacks are still waiting for B
    wait_idle();
    tb_top.wait_axi_quiet();
  endtask

  // Set-up of the stream in sets 0 to RETRY_SETS - 1 of the directory cache's 512: every victim
  // line Modified, and in MD the fills that push their entries out and leave those sets full of
  // dirty entries. The other sets hold no entries, so the stream's reads (sets THRASH_SET0 to
  // THRASH_SET0 + THRASH_SETS - 1) find 104 of their 160 sets empty.
  task automatic thrash_retry_setup(string name, output line_addr_t victims[$],
                                    output int owner_of[line_addr_t]);
    // victim lines Modified, eight to a set in RETRY_SETS sets
    for (int i = 0; i < RETRY_VICTIMS_PER_AGENT * NUM_CACHE_AGENTS; i++) begin
      line_addr_t l;
      int a;
      l = make_md_line(i % RETRY_SETS, i / RETRY_SETS);
      a = i % NUM_CACHE_AGENTS;
      victims.push_back(l);
      owner_of[l] = a;
      push_req(a, REQ_READ_UNIQUE, l, tb_cycle);
      push_cmd(a, CMD_STORE, l, tb_cycle);
    end
    wait_idle();

    // MD: 17 reads of other lines per set push the victim lines' entries out and leave dirty ones
    if (tb_variant_md != 0) begin
      for (int j = 0; j < RETRY_FILLS; j++)
      push_req((j + 3) % NUM_CACHE_AGENTS, REQ_READ_SHARED, make_md_line(
               j % RETRY_SETS, RETRY_FILL_TAG + j / RETRY_SETS), tb_cycle);
      thrash_written_back(name, victims, owner_of);
    end
    tb_top.wait_axi_quiet();
  endtask

  // The thrashing stream with the retry path's own timing: retry messages 1 to 4 cycles in the
  // fabric and a granted request resent 0 to 6 cycles after its grant. Each agent holds 128 lines
  // Modified, eight to a set in sets 0 to 255, and in MD 4,352 reads of other lines leave those
  // sets full of dirty entries first. The busier of R and W must be 95% busy, as in
  // target_thrash_rate, every request must complete and none may be retried twice.
  task automatic t_thrash_retry(string name, output string reason);
    line_addr_t victims[$];
    int owner_of[line_addr_t];
    thrash_window_t m;
    longint accepted;
    longint retry_acks;
    longint credit_grants;
    reason = "";
    thrash_retry_setup(name, victims, owner_of);
    thrash_stream(victims, owner_of, 0, m);

    accepted = 0;
    retry_acks = 0;
    credit_grants = 0;
    for (int c = 0; c < NUM_CLS; c++) accepted += tb_top.u_bw_counters.req_accepted[c];
    for (int c = 0; c < NUM_RETRY_CLS; c++) begin
      retry_acks += tb_top.u_bw_counters.retry_acks[c];
      credit_grants += tb_top.u_bw_counters.credit_grants[c];
    end
    $display(
        "MEASURE %s AXI R %0.1f%% and W %0.1f%% busy over %0d cycles, busier %0.1f%% (target 95%%)",
        name, 100.0 * m.r_busy, 100.0 * m.w_busy, THRASH_WINDOW, 100.0 * m.bound);
    $display("MEASURE %s %0.3f requests accepted per cycle, %0d RETRY_ACK and %0d CREDIT_GRANT",
             name, real'(accepted) / real'(THRASH_WINDOW), retry_acks, credit_grants);
    $display("MEASURE %s tracker entries in use: mean %0.1f, max %0d", name,
             real'(m.active_sum) / real'(THRASH_WINDOW), m.active_max);
    tb_top.u_bw_counters.report(name);

    thrash_offer_check(name, m);
    thrash_retry_check(name, m);
    if (!thrash_target_met(name, m))
      reason = $sformatf(
          "target missed: AXI R %0.1f%% and W %0.1f%% busy with %0d RETRY_ACK, target 95%%",
          100.0 * m.r_busy,
          100.0 * m.w_busy,
          retry_acks
      );
  endtask

  // The stream of target_thrash_retry with the fabric spending REQ credits in another order:
  // oldest message first (target_thrash_newfirst), so new requests made before a grant take the
  // class credits ahead of its resend, or granted resends ahead of every new request
  // (target_thrash_resendfirst). The busier of AXI R and W must be 95% busy, as in
  // target_thrash_rate, every request must complete and none may be retried twice. On average
  // at least 100 of the 108 entries that caching agents may use must hold requests, and at most
  // 2 * GRANT_CAP grants may wait for their resend to reach the home.
  task automatic t_thrash_order(string name, output string reason);
    line_addr_t victims[$];
    int owner_of[line_addr_t];
    thrash_window_t m;
    longint accepted;
    longint offered;
    real active_mean;
    real unsent_mean;
    reason = "";
    thrash_retry_setup(name, victims, owner_of);
    thrash_stream(victims, owner_of, 1, m);

    // the measures of target_thrash_rate
    thrash_rate_report(name, m);
    $display("MEASURE %s AXI R %0.1f%% and W %0.1f%% busy, busier %0.1f%% (target 95%%)", name,
             100.0 * m.r_busy, 100.0 * m.w_busy, 100.0 * m.bound);

    // and those of the retry path
    accepted = 0;
    offered = 0;
    for (int c = 0; c < NUM_CLS; c++) begin
      accepted += tb_top.u_bw_counters.req_accepted[c];
      offered += tb_top.u_bw_counters.req_offered[c];
    end
    $display(
        "MEASURE %s %0d REQ messages in the window (Victim %0d, coherent %0d, I/O %0d), %0.3f requests accepted per cycle",
        name, offered, tb_top.u_bw_counters.req_offered[CLS_VICTIM],
        tb_top.u_bw_counters.req_offered[CLS_COH], tb_top.u_bw_counters.req_offered[CLS_IO],
        real'(accepted) / real'(THRASH_WINDOW));
    $display(
        "MEASURE %s RETRY_ACK Victim %0d, coherent %0d, I/O write %0d, I/O read %0d; CREDIT_GRANT Victim %0d, coherent %0d, I/O write %0d, I/O read %0d",
        name, tb_top.u_bw_counters.retry_acks[CLS_VICTIM], tb_top.u_bw_counters.retry_acks[CLS_COH],
        tb_top.u_bw_counters.retry_acks[CLS_IO], tb_top.u_bw_counters.retry_acks[CLS_IO_READ],
        tb_top.u_bw_counters.credit_grants[CLS_VICTIM],
        tb_top.u_bw_counters.credit_grants[CLS_COH], tb_top.u_bw_counters.credit_grants[CLS_IO],
        tb_top.u_bw_counters.credit_grants[CLS_IO_READ]);
    active_mean = real'(m.active_sum) / real'(THRASH_WINDOW);
    unsent_mean = real'(tb_top.u_bw_counters.grants_unsent_sum) / real'(tb_top.u_bw_counters.cycles);
    $display("MEASURE %s tracker entries in use: mean %0.1f of %0d (at least %0d), max %0d", name,
             active_mean, THRASH_AGENT_ENTRIES, THRASH_ORDER_IN_USE, m.active_max);
    $display(
        "MEASURE %s grants whose resend has not reached the home: mean %0.2f (at most %0d), max %0d",
        name, unsent_mean, THRASH_ORDER_UNSENT, tb_top.u_bw_counters.grants_unsent_max);
    tb_top.u_bw_counters.report(name);

    thrash_offer_check(name, m);
    thrash_retry_check(name, m);
    tb_check(active_mean >= real'(THRASH_ORDER_IN_USE), $sformatf(
             "%s: %0.1f tracker entries in use on average, fewer than %0d of %0d", name,
             active_mean, THRASH_ORDER_IN_USE, THRASH_AGENT_ENTRIES));
    tb_check(unsent_mean <= real'(THRASH_ORDER_UNSENT), $sformatf(
             "%s: %0.2f grants wait for their resend on average, more than %0d", name,
             unsent_mean, THRASH_ORDER_UNSENT));
    if (!thrash_target_met(name, m))
      reason = $sformatf(
          "target missed: AXI R %0.1f%% and W %0.1f%% busy with %0d RETRY_ACK, %0.1f entries in use, target 95%%",
          100.0 * m.r_busy,
          100.0 * m.w_busy,
          tb_top.u_bw_counters.retry_acks[CLS_VICTIM] + tb_top.u_bw_counters.retry_acks[CLS_COH],
          active_mean
      );
  endtask

  function automatic bit owns(string name);
    return name inside {"md_prov_meta_shared", "md_prov_owner_dirty", "md_prov_meta_ue",
                        "md_prov_read_error", "md_prov_stale", "md_prov_read_not_taken",
                        "md_prov_early_meta", "md_prov_all_busy", "md_prov_degraded",
                        "md_prov_io_read", "md_prov_stream", "target_thrash_rate",
                        "target_thrash_retry", "target_thrash_newfirst",
                        "target_thrash_resendfirst"};
  endfunction

  function automatic bit configure(string name);
    if (!owns(name)) return 0;
    case (name)
      "md_prov_early_meta", "md_prov_owner_dirty", "md_prov_stale": begin
        knob_fab_delay_min = 1;
        knob_fab_delay_max = 1;
      end
      "md_prov_all_busy": knob_axi_fixed_lat = 40;
      "md_prov_stream": begin
        knob_fab_delay_min = 1;
        knob_fab_delay_max = 1;
        knob_fab_dat_depth = 63;
        knob_axi_fixed_lat = 100;
      end
      "target_thrash_rate", "target_thrash_retry", "target_thrash_newfirst",
          "target_thrash_resendfirst": begin
        knob_en_victim = 1;
        knob_fab_delay_min = 1;
        knob_fab_delay_max = 1;
        knob_fab_dat_depth = 63;
        knob_fab_snp_depth = 16;
        knob_fab_rsp_depth = 16;
        knob_axi_fixed_lat = 100;
        knob_axi_b_lat = 100;
        knob_rnd_reqs = 0;
        knob_watchdog = 20000;
        if (name inside {"target_thrash_retry", "target_thrash_newfirst"}) begin
          knob_fab_delay_max = 2;
          knob_fab_req_delay_min = 0;
          knob_fab_req_delay_max = 0;
          knob_fab_retry_delay_min = 1;
          knob_fab_retry_delay_max = 4;
          knob_fab_resend_max = 6;
        end
        if (name == "target_thrash_newfirst") knob_fab_req_order = FAB_ORDER_OLDEST;
        if (name == "target_thrash_resendfirst") begin
          knob_fab_req_order = FAB_ORDER_RESENDS;
          knob_fab_delay_min = 2;
          knob_fab_delay_max = 2;
          knob_fab_resend_max = 6;
        end
      end
      default: ;
    endcase
    return 1;
  endfunction

  task automatic run(string name, output string reason);
    reason = "";
    if (tb_variant_md == 0 && !(name inside {"target_thrash_rate", "target_thrash_retry",
                                               "target_thrash_newfirst",
                                               "target_thrash_resendfirst"})) begin
      reason = $sformatf("%s runs on the MD build only", name);
      return;
    end
    case (name)
      "md_prov_meta_shared": t_meta_shared(reason);
      "md_prov_owner_dirty": t_owner_dirty(reason);
      "md_prov_meta_ue": t_meta_ue(reason);
      "md_prov_read_error": t_read_error(reason);
      "md_prov_stale": t_stale(reason);
      "md_prov_read_not_taken": t_read_not_taken(reason);
      "md_prov_early_meta": t_early_meta(reason);
      "md_prov_all_busy": t_all_busy(reason);
      "md_prov_degraded": t_degraded(reason);
      "md_prov_io_read": t_io_read(reason);
      "md_prov_stream": t_stream(reason);
      "target_thrash_rate": t_thrash_rate(name, reason);
      "target_thrash_retry": t_thrash_retry(name, reason);
      "target_thrash_newfirst", "target_thrash_resendfirst": t_thrash_order(name, reason);
      default: reason = $sformatf("unknown test %s", name);
    endcase
  endtask

  // Dispatch
  `WF_TB_DISPATCH(owns(tb_test_name))

endmodule
