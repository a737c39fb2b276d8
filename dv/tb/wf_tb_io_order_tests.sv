// Top-level tests of I/O write order: a window refilled as each COMP arrives, and later writes
// that hold every way of a set
`include "wf_tb_dispatch.svh"

module wf_tb_io_order_tests
  import wf_pkg::*;
  import wf_tb_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  localparam int HOME = int'(HOME_ID);
  localparam int WINDOW = int'(wf_cfg_pkg::IO_WRITE_WINDOW);

  // Window refill
  localparam int REFILL_WRITES = 300;
  localparam int REFILL_LINES = 16;
  localparam int RANDOM_WRITES = 400;
  localparam int RANDOM_LINES = 12;
  localparam int STALL_LIMIT = 3000;
  localparam int READ_GAP_MAX = 6;
  localparam int POOL_READ_PCT = 40;
  localparam int PARTIAL_PCT = 25;
  localparam int IO_LINE_SET = 1500;
  localparam int IO_LINE_TAG = 6;
  localparam int FRESH_TAG = 200;

  // Set held by later writes
  localparam int ATOMIC_AGENT = 0;
  localparam int READER = 15;
  localparam int HELD_SF_SET = 900;
  localparam int HELD_MD_SET = 77;
  localparam int HELD_TAG = 20;
  localparam int SCENE_WAIT = 2000;
  localparam int LINK_WAIT = 40;
  localparam int ANSWER_LIMIT = 5000;

  `include "wf_tb_helpers.svh"

  // Port observations. Each I/O agent's writes are numbered from 0 in io_seq order from the
  // start of the test, so a number does not wrap with io_seq.
  bit watching = 0;
  io_seq_t seq_base[NUM_IO_AGENTS];
  int txn_write[NUM_IO_AGENTS][256];
  longint write_arrival[NUM_IO_AGENTS][int];
  longint write_pull[NUM_IO_AGENTS][int];
  longint write_comp[NUM_IO_AGENTS][int];
  int oldest_open[NUM_IO_AGENTS];
  int writes_per_agent;
  longint comps_seen;
  longint pull_to_cache[NUM_CACHE_AGENTS];
  longint last_msg_to[NUM_AGENTS];
  longint proto_irq_cycle;

  // The first COMP that left ahead of an older write of its agent
  int order_agent;
  int order_write;
  int order_oldest;
  longint order_cycle;

  function automatic int io_index(agent_id_t agent);
    if (int'(agent) < IO_AGENT_BASE || int'(agent) >= NUM_AGENTS) return -1;
    return int'(agent) - IO_AGENT_BASE;
  endfunction

  // Every write in flight is at most 255 ahead of its agent's oldest write without COMP
  function automatic int write_number(int a, io_seq_t seq);
    return oldest_open[a] + int'(io_seq_t'(seq - seq_base[a] - io_seq_t'(oldest_open[a])));
  endfunction

  task automatic start_watch();
    seq_base[0] = tb_top.g_io[0].u_agent.next_seq[knob_slice];
    seq_base[1] = tb_top.g_io[1].u_agent.next_seq[knob_slice];
    for (int a = 0; a < NUM_IO_AGENTS; a++) begin
      write_arrival[a].delete();
      write_pull[a].delete();
      write_comp[a].delete();
      oldest_open[a] = 0;
      for (int t = 0; t < 256; t++) txn_write[a][t] = -1;
    end
    foreach (pull_to_cache[a]) pull_to_cache[a] = -1;
    foreach (last_msg_to[a]) last_msg_to[a] = -1;
    comps_seen = 0;
    proto_irq_cycle = -1;
    order_agent = -1;
    order_write = -1;
    order_oldest = -1;
    order_cycle = -1;
    watching = 1;
  endtask

  function automatic void note_write_arrival(req_msg_t req);
    int a;
    int k;
    a = io_index(req.src);
    if (a < 0) return;
    k = write_number(a, req.io_seq);
    txn_write[a][req.txn] = k;
    if (!write_arrival[a].exists(k)) write_arrival[a][k] = tb_cycle;
  endfunction

  function automatic void note_io_rsp(rsp_msg_t rsp);
    int a;
    int k;
    a = io_index(rsp.tgt);
    if (a < 0) return;
    k = txn_write[a][rsp.txn];
    if (k < 0) return;
    if (rsp.opcode == RSP_DATA_PULL) write_pull[a][k] = tb_cycle;
    if (rsp.opcode != RSP_COMP) return;
    comps_seen++;
    if (order_write < 0 && (k != oldest_open[a] || write_comp[a].exists(k))) begin
      order_agent  = a;
      order_write  = k;
      order_oldest = oldest_open[a];
      order_cycle  = tb_cycle;
    end
    write_comp[a][k] = tb_cycle;
    while (write_comp[a].exists(oldest_open[a])) oldest_open[a]++;
  endfunction

  always @(posedge clk) begin
    if (rst_n && watching) begin
      if (tb_top.fab_home_req_valid &&
          tb_top.fab_home_req.opcode inside {REQ_IO_WRITE, REQ_IO_WRITE_PARTIAL})
        note_write_arrival(tb_top.fab_home_req);
      if (tb_top.home_fab_rsp_valid) begin
        note_io_rsp(tb_top.home_fab_rsp);
        if (tb_top.home_fab_rsp.opcode == RSP_DATA_PULL &&
            int'(tb_top.home_fab_rsp.tgt) < NUM_CACHE_AGENTS)
          pull_to_cache[tb_top.home_fab_rsp.tgt] = tb_cycle;
        if (int'(tb_top.home_fab_rsp.tgt) < NUM_AGENTS)
          last_msg_to[tb_top.home_fab_rsp.tgt] = tb_cycle;
      end
      if (tb_top.home_fab_snp_valid && int'(tb_top.home_fab_snp.tgt) < NUM_AGENTS)
        last_msg_to[tb_top.home_fab_snp.tgt] = tb_cycle;
      if (tb_top.home_fab_dat_valid && int'(tb_top.home_fab_dat.tgt) < NUM_AGENTS)
        last_msg_to[tb_top.home_fab_dat.tgt] = tb_cycle;
      if (tb_top.home_irq && proto_irq_cycle < 0) proto_irq_cycle = tb_cycle;
    end
  end

  // Stimulus
  function automatic void push_write(int agent, req_opcode_e opcode, line_addr_t line_addr,
                                     line_data_t data, line_be_t be);
    tb_cmd_t c;
    c.kind = CMD_REQ;
    c.cycle = tb_cycle;
    c.opcode = opcode;
    c.line_addr = line_addr;
    c.atomic_op = ATM_ADD;
    c.value = '0;
    c.io_data = data;
    c.io_be = be;
    c.fixed = 0;
    c.word = 0;
    c.compare = '0;
    agent_cmd_q[agent].push_back(c);
  endfunction

  // Word 0 names the agent and the write, the rest is random
  function automatic line_data_t write_data(int agent, int k);
    line_data_t data;
    data = {16{$urandom}};
    data[31:0] = {8'(agent), 24'(k)};
    return data;
  endfunction

  function automatic line_data_t merge_bytes(line_data_t old, line_data_t data, line_be_t be);
    line_data_t value;
    value = old;
    for (int b = 0; b < LINE_BYTES; b++) if (be[b]) value[b*8+:8] = data[b*8+:8];
    return value;
  endfunction

  function automatic line_addr_t io_line(int a, int j);
    return make_line(IO_LINE_SET + 16 * a + j, IO_LINE_TAG);
  endfunction

  function automatic line_addr_t fresh_line(int n);
    return make_line(n % SF_SETS, FRESH_TAG + n / SF_SETS);
  endfunction

  // Caching agents' reads: one open at a time per agent, of a fresh line or, in the random test,
  // sometimes of a line the I/O agents write
  int fresh_count = 0;
  longint read_next[NUM_CACHE_AGENTS];
  line_addr_t read_pool[$];

  function automatic void keep_reads(bit mixed);
    line_addr_t l;
    for (int a = 0; a < NUM_CACHE_AGENTS; a++) begin
      if (agent_outstanding[a] != 0 || agent_cmd_q[a].size() != 0 || tb_cycle < read_next[a])
        continue;
      if (mixed) begin
        read_next[a] = tb_cycle + $urandom_range(READ_GAP_MAX);
        if ($urandom_range(99) < POOL_READ_PCT) begin
          l = read_pool[$urandom_range(read_pool.size()-1)];
          if (copy_of(a, l) == GS_I) begin
            push_req(a, ($urandom_range(1) == 0) ? REQ_READ_SHARED : REQ_READ_UNIQUE, l, tb_cycle);
            continue;
          end
        end
      end
      push_req(a, REQ_READ_SHARED, fresh_line(fresh_count), tb_cycle);
      fresh_count++;
    end
  endfunction

  // Records
  function automatic int find_rec(int agent, line_addr_t line_addr, int first);
    for (int i = first; i < req_log.size(); i++)
    if (req_log[i].agent == agent && req_log[i].line_addr == line_addr) return i;
    return -1;
  endfunction

  // The record of write k of I/O agent a, the agent's k-th write from index first on
  function automatic int write_rec(int a, int k, int first);
    int n;
    n = 0;
    for (int i = first; i < req_log.size(); i++) begin
      if (req_log[i].agent != IO_AGENT_BASE + a ||
          !(req_log[i].opcode inside {REQ_IO_WRITE, REQ_IO_WRITE_PARTIAL}))
        continue;
      if (n == k) return i;
      n++;
    end
    return -1;
  endfunction

  // Wait until the agent's request for a line has reached the slice
  task automatic wait_sent(int agent, line_addr_t line_addr, int first, output int rec);
    rec = find_rec(agent, line_addr, first);
    for (int c = 0; c < SCENE_WAIT && (rec < 0 || req_log[rec].first_send_cycle < 0); c++) begin
      @(posedge clk);
      rec = find_rec(agent, line_addr, first);
    end
    if (rec >= 0 && req_log[rec].first_send_cycle < 0) rec = -1;
  endtask

  function automatic string cycle_text(longint cycle);
    return (cycle < 0) ? "never" : $sformatf("%0d", cycle);
  endfunction

  function automatic longint arrival_of(int a, int k);
    return write_arrival[a].exists(k) ? write_arrival[a][k] : -1;
  endfunction

  function automatic longint pull_of(int a, int k);
    return write_pull[a].exists(k) ? write_pull[a][k] : -1;
  endfunction

  function automatic longint comp_of(int a, int k);
    return write_comp[a].exists(k) ? write_comp[a][k] : -1;
  endfunction

  function automatic string write_text(int a, int k, int first);
    int rec;
    rec = write_rec(a, k, first);
    return $sformatf(
        "agent %0d write %0d (io_seq %0d, line %h) reached the slice at %s, DATA_PULL at %s, COMP at %s",
        IO_AGENT_BASE + a,
        k,
        io_seq_t'(seq_base[a] + io_seq_t'(k)),
        (rec < 0) ? line_addr_t'(0) : req_log[rec].line_addr,
        cycle_text(
            arrival_of(a, k)
        ),
        cycle_text(
            pull_of(a, k)
        ),
        cycle_text(
            comp_of(a, k)
        )
    );
  endfunction

  // The ERR_PROTO log, read without counting a check
  task automatic read_proto_log(output bit valid, output int agent, output line_addr_t line_addr,
                                output int count);
    logic [31:0] info;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] number;
    addr_t pa;
    bit err;
    tb_top.u_apb.apb_read(reg_err(int'(ERR_PROTO), 2), info, err);
    tb_top.u_apb.apb_read(reg_err(int'(ERR_PROTO), 0), low, err);
    tb_top.u_apb.apb_read(reg_err(int'(ERR_PROTO), 1), high, err);
    tb_top.u_apb.apb_read(reg_err(int'(ERR_PROTO), 3), number, err);
    valid = info[31];
    agent = int'(info[4:0]);
    pa = {high[15:0], low};
    line_addr = pa[ADDR_W-1:LINE_OFS_W];
    count = int'(number[15:0]);
  endtask

  // Every log class empty, with ERR_PROTO first since it names the write that broke the window
  task automatic check_logs(string what, int first, inout string reason);
    bit valid;
    int agent;
    int count;
    line_addr_t line_addr;
    read_proto_log(valid, agent, line_addr, count);
    tb_check(!valid && count == 0, $sformatf(
             "%s: ERR_PROTO logged %0d times, first for agent %0d line %h (interrupt at cycle %s)",
             what,
             count,
             agent,
             line_addr,
             cycle_text(
                 proto_irq_cycle
             )
             ));
    if ((valid || count != 0) && reason == "")
      reason = $sformatf("ERR_PROTO logged for agent %0d line %h", agent, line_addr);
    if (valid) begin
      // the logged write is the last one of that line to reach the slice before the interrupt
      int a;
      int logged;
      a = io_index(agent_id_t'(agent));
      logged = -1;
      if (a >= 0)
        for (int k = 0; k < writes_per_agent; k++) begin
          int rec;
          if (!write_arrival[a].exists(k)) continue;
          rec = write_rec(a, k, first);
          if (rec >= 0 && req_log[rec].line_addr == line_addr &&
              (proto_irq_cycle < 0 || write_arrival[a][k] <= proto_irq_cycle))
            logged = k;
        end
      if (logged >= 0) $display("%s: ERR_PROTO names %s", what, write_text(a, logged, first));
    end
    for (int c = 0; c < NUM_ERR_CLS; c++) begin
      if (c == int'(ERR_PROTO)) continue;
      expect_reg(reg_err(c, 2), 32'd0, 32'h8000_0000, $sformatf("%s class %0d VALID", what, c));
      expect_reg(reg_err(c, 3), 32'd0, 32'h0000_FFFF, $sformatf("%s class %0d ERR_COUNT", what, c));
    end
  endtask

  // The first COMP out of io_seq order, with the write before its window and where its COMP was
  function automatic void order_report(string what, int first, inout string reason);
    int earlier;
    int rec;
    tb_check(order_write < 0, $sformatf(
             "%s: agent %0d sent the COMP of write %0d at cycle %0d while write %0d had none",
             what,
             IO_AGENT_BASE + order_agent,
             order_write,
             order_cycle,
             order_oldest
             ));
    if (order_write < 0) return;
    if (reason == "")
      reason = $sformatf(
          "COMP of agent %0d write %0d at cycle %0d before that of write %0d",
          IO_AGENT_BASE + order_agent,
          order_write,
          order_cycle,
          order_oldest
      );
    $display("%s: %s", what, write_text(order_agent, order_write, first));
    earlier = order_write - WINDOW;
    if (earlier < 0) return;
    rec = write_rec(order_agent, earlier, first);
    $display("%s: %s, and its COMP reached the agent at %s", what, write_text(order_agent, earlier,
                                                                              first), cycle_text(
             (rec < 0 || !req_log[rec].done) ? -1 : req_log[rec].complete_cycle));
  endfunction

  // Once the slice is idle, the COMP order, the logs and every written line against its expected
  // value. The test's reason takes the first failure of the order or the logs.
  task automatic close_writes(string what, int first, line_data_t expected[line_addr_t],
                              string expected_text, inout string reason);
    wait_idle();
    watching = 0;
    order_report(what, first, reason);
    check_logs(what, first, reason);
    tb_top.wait_axi_quiet();
    foreach (expected[l])
      tb_check(mem_read(l) == expected[l], $sformatf(
               "%s: line %h holds %h, %s %h", what, l, mem_read(l), expected_text, expected[l]));
  endtask

  // Writes kept at the window beside caching agents' traffic. In the directed test agent 16
  // writes REFILL_LINES lines in turn, and in the random test both I/O agents write lines of their
  // own at random, some of them partially. A caching agent with nothing in flight reads a fresh
  // line, or in the random test sometimes a line the I/O agents write. The list adds random reads
  // and upgrades, so that the slice takes a request nearly every cycle while the writes complete.
  task automatic t_io_window(bit random, string what, output string reason);
    int agents;
    int writes;
    int lines;
    int first;
    longint last_progress;
    longint seen;
    line_data_t expected[line_addr_t];
    reason = "";
    agents = random ? NUM_IO_AGENTS : 1;
    writes = random ? RANDOM_WRITES : REFILL_WRITES;
    lines = random ? RANDOM_LINES : REFILL_LINES;
    writes_per_agent = writes;
    reg_write(REG_IRQ_ENABLE, 32'h1 << int'(ERR_PROTO));
    start_watch();
    first = req_log.size();
    foreach (read_next[a]) read_next[a] = tb_cycle;
    read_pool.delete();

    // queued at once, so each agent sends its next write as soon as its window has room
    for (int a = 0; a < agents; a++) begin
      for (int j = 0; j < lines; j++) begin
        read_pool.push_back(io_line(a, j));
        expected[io_line(a, j)] = mem_read(io_line(a, j));
      end
      for (int k = 0; k < writes; k++) begin
        line_addr_t l;
        line_data_t data;
        line_be_t be;
        bit partial;
        l = io_line(a, random ? $urandom_range(lines - 1) : k % lines);
        partial = random && $urandom_range(99) < PARTIAL_PCT;
        data = write_data(IO_AGENT_BASE + a, k);
        be = partial ? {$urandom, $urandom} : '1;
        if (be == '0) be[0] = 1'b1;
        expected[l] = merge_bytes(expected[l], data, be);
        push_write(IO_AGENT_BASE + a, partial ? REQ_IO_WRITE_PARTIAL : REQ_IO_WRITE, l, data, be);
      end
    end

    // reads go on until every write has its COMP
    last_progress = tb_cycle;
    seen = 0;
    while (comps_seen < agents * writes) begin
      @(posedge clk);
      keep_reads(random);
      if (comps_seen != seen) begin
        seen = comps_seen;
        last_progress = tb_cycle;
      end
      if (tb_cycle - last_progress > STALL_LIMIT) break;
    end

    if (comps_seen < agents * writes) begin
      for (int a = 0; a < agents; a++) begin
        int later;
        if (oldest_open[a] >= writes) continue;
        later = 0;
        for (int k = oldest_open[a] + 1; k < writes; k++)
        if (write_arrival[a].exists(k) && !write_comp[a].exists(k)) later++;
        tb_error($sformatf(
                 "%s: no COMP for %0d cycles, %s, and %0d later writes wait",
                 what,
                 STALL_LIMIT,
                 write_text(
                     a, oldest_open[a], first
                 ),
                 later
                 ));
        if (reason == "")
          reason = $sformatf(
              "agent %0d write %0d got no COMP in %0d cycles, %0d later writes wait behind it",
              IO_AGENT_BASE + a,
              oldest_open[a],
              STALL_LIMIT,
              later
          );
      end
      order_report(what, first, reason);
      check_logs(what, first, reason);
      watching = 0;
      return;
    end

    // the I/O agents take their last COMPs and the reads drain
    close_writes(what, first, expected, "the last writes left", reason);
    foreach (expected[l])
      if (mem_read(l) != expected[l] && reason == "")
        reason = $sformatf("line %h does not hold its last write", l);
    $display("%s: %0d writes of %0d I/O agents beside %0d reads of fresh lines", what,
             agents * writes, agents, fresh_count);
  endtask

  // Later writes holding every way of a set while their agents' earlier writes wait behind a
  // read of the set's one other line. Agent 0's atomic of L0 keeps the read waiting until its
  // WR_DATA, held in the fabric, is let go. By then each later write has taken a line of the set
  // from its holder, and the read needs a way of the set.
  task automatic t_io_write_set_held(string what, output string reason);
    int ways;
    int later;
    int first;
    int idx;
    int atomic_rec;
    int read_rec;
    int recs[$];
    int open;
    bit all_pulled;
    longint release_cycle;
    line_addr_t lines[$];
    line_data_t data[line_addr_t];
    line_data_t first_data[NUM_IO_AGENTS];
    reason = "";
    ways = (tb_variant_md != 0) ? MD_WAYS : SF_WAYS;
    later = ways / NUM_IO_AGENTS;
    writes_per_agent = later + 1;
    if (later + 1 > WINDOW) begin
      reason =
          $sformatf("needs a window of %0d writes, the configuration has %0d", later + 1, WINDOW);
      return;
    end
    for (int j = 0; j <= ways; j++)
      lines.push_back((tb_variant_md != 0) ? make_md_line(HELD_MD_SET, HELD_TAG + j) : make_line(
                      HELD_SF_SET, HELD_TAG + j));
    start_watch();

    // L1 and up fill the set, each held E by a caching agent
    for (int j = 1; j <= ways; j++) begin
      do_req(j, REQ_READ_SHARED, lines[j], idx);
      expect_grant(idx, GS_E, HOME, 0, $sformatf("%s: line %0d of the set", what, j));
    end

    // the atomic of L0 is pulled and its data held
    first = req_log.size();
    tb_top.u_fabric.wr_data_hold[ATOMIC_AGENT] = 1;
    push_req(ATOMIC_AGENT, REQ_ATOMIC, lines[0], tb_cycle, ATM_ADD);
    for (int c = 0; c < SCENE_WAIT && pull_to_cache[ATOMIC_AGENT] < 0; c++) @(posedge clk);
    if (pull_to_cache[ATOMIC_AGENT] < 0) begin
      reason = "the atomic of L0 got no DATA_PULL";
      tb_top.u_fabric.wr_data_hold[ATOMIC_AGENT] = 0;
      return;
    end
    atomic_rec = find_rec(ATOMIC_AGENT, lines[0], first);

    // a read of L0 behind the atomic, then each I/O agent's next write of L0 behind the read
    push_req(READER, REQ_READ_SHARED, lines[0], tb_cycle);
    wait_sent(READER, lines[0], first, read_rec);
    wait_cycles(LINK_WAIT);
    for (int a = 0; a < NUM_IO_AGENTS; a++) begin
      first_data[a] = write_data(IO_AGENT_BASE + a, 0);
      push_write(IO_AGENT_BASE + a, REQ_IO_WRITE, lines[0], first_data[a], '1);
    end
    for (int a = 0; a < NUM_IO_AGENTS; a++) begin
      wait_sent(IO_AGENT_BASE + a, lines[0], first, idx);
      recs.push_back(idx);
    end
    wait_cycles(LINK_WAIT);
    if (read_rec < 0 || recs[0] < 0 || recs[1] < 0) begin
      reason = "the read or the writes of L0 did not reach the slice";
      tb_top.u_fabric.wr_data_hold[ATOMIC_AGENT] = 0;
      return;
    end

    // the later writes, one for each line that fills the set
    for (int a = 0; a < NUM_IO_AGENTS; a++)
      for (int i = 0; i < later; i++) begin
        line_addr_t l;
        l = lines[1+a*later+i];
        data[l] = write_data(IO_AGENT_BASE + a, 1 + i);
        push_write(IO_AGENT_BASE + a, REQ_IO_WRITE, l, data[l], '1);
      end
    all_pulled = 0;
    for (int c = 0; c < SCENE_WAIT && !all_pulled; c++) begin
      @(posedge clk);
      all_pulled = 1;
      for (int a = 0; a < NUM_IO_AGENTS; a++)
      for (int k = 1; k <= later; k++) if (!write_pull[a].exists(k)) all_pulled = 0;
    end
    wait_cycles(LINK_WAIT);
    for (int a = 0; a < NUM_IO_AGENTS; a++)
      for (int k = 0; k <= later; k++) begin
        idx = write_rec(a, k, first);
        if (idx >= 0 && k > 0) recs.push_back(idx);
        $display("%s: before the atomic's data, %s", what, write_text(a, k, first));
      end

    // the atomic's data goes on, and every request must be answered
    tb_top.u_fabric.wr_data_hold[ATOMIC_AGENT] = 0;
    release_cycle = tb_cycle;
    recs.push_back(atomic_rec);
    recs.push_back(read_rec);
    open = recs.size();
    for (int c = 0; c < ANSWER_LIMIT && open != 0; c++) begin
      @(posedge clk);
      open = 0;
      foreach (recs[i]) if (!req_log[recs[i]].done) open++;
    end
    if (open != 0) begin
      foreach (recs[i])
      tb_check(req_log[recs[i]].done, $sformatf(
               "%s: agent %0d %s of line %h not answered %0d cycles after the atomic's data went on at cycle %0d",
               what,
               req_log[recs[i]].agent,
               req_log[recs[i]].opcode.name(),
               req_log[recs[i]].line_addr,
               ANSWER_LIMIT,
               release_cycle
               ));
      for (int a = 0; a < NUM_IO_AGENTS; a++)
      for (int k = 0; k <= later; k++)
      $display("%s: at the end, %s", what, write_text(a, k, first));
      $display("%s: atomic done %0d at %0d, agent %0d's last message from the home at %s", what,
               req_log[atomic_rec].done, req_log[atomic_rec].complete_cycle, READER, cycle_text(
               last_msg_to[READER]));
      reason = $sformatf(
          "%0d of %0d requests unanswered %0d cycles after the atomic's data went on, the ReadShared of L0 %s",
          open,
          recs.size(),
          ANSWER_LIMIT,
          req_log[read_rec].done ? "answered" : "among them"
      );
      watching = 0;
      return;
    end

    // COMP order, logs and memory
    close_writes(what, first, data, "written", reason);
    begin
      int last;
      last = (pull_of(1, 0) > pull_of(0, 0)) ? 1 : 0;
      tb_check(mem_read(lines[0]) == first_data[last], $sformatf(
               "%s: L0 holds %h, the last write pulled (agent %0d) wrote %h",
               what,
               mem_read(
                   lines[0]
               ),
               IO_AGENT_BASE + last,
               first_data[last]
               ));
    end
  endtask

  function automatic bit owns(string name);
    return name inside {"io_window_refill", "io_window_random", "io_write_set_held"};
  endfunction

  function automatic bit configure(string name);
    if (!owns(name)) return 0;
    case (name)
      // REQ reaches the slice in the cycle it is sent, and every other message the next cycle
      "io_window_refill": begin
        knob_fab_delay_min = 0;
        knob_fab_delay_max = 0;
        knob_fab_reorder   = 0;
      end
      "io_window_random": begin
        knob_fab_delay_min = 0;
        knob_fab_delay_max = 3;
        knob_fab_reorder   = 1;
      end
      default: begin
        knob_fab_delay_min = 1;
        knob_fab_delay_max = 1;
        knob_fab_reorder   = 0;
      end
    endcase
    return 1;
  endfunction

  task automatic run(string name, output string reason);
    reason = "";
    case (name)
      "io_window_refill": t_io_window(0, name, reason);
      "io_window_random": t_io_window(1, name, reason);
      "io_write_set_held": t_io_write_set_held(name, reason);
      default: reason = $sformatf("unknown test %s", name);
    endcase
  endtask

  // Dispatch
  `WF_TB_DISPATCH(owns(tb_test_name))

endmodule
