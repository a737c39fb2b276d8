// Top-level tests of admission beside retried requests, the I/O write reserve, the window's retry
// counters and the MD pending-write metadata check
`include "wf_tb_dispatch.svh"

module wf_tb_admit_tests
  import wf_pkg::*;
  import wf_tb_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  localparam int IO_AGENT = IO_AGENT_BASE;
  localparam int WAITING = 3;
  localparam int FREED = WAITING + 2;
  localparam int GRANTABLE = WAITING < int'(GRANT_CAP) ? WAITING : int'(GRANT_CAP);
  localparam int ADMITTED = FREED - GRANTABLE;
  localparam int ADMIT_WAIT = 400;
  localparam int HELD_WRITE = 5;
  localparam int SLOW_READ_LATENCY = 3000;
  localparam int ISSUE_WAIT = 3000;
  localparam int FILLER = 15;

  `include "wf_tb_helpers.svh"

  // Retry-path messages in the order the fabric takes them
  typedef struct {
    longint     cycle;
    retry_msg_t msg;
  } retry_seen_t;

  retry_seen_t retry_seen[$];

  always @(posedge clk) begin
    if (!rst_n) retry_seen.delete();
    else if (tb_top.home_fab_retry_valid && tb_top.fab_home_retry_ready)
      retry_seen.push_back('{cycle: tb_cycle, msg: tb_top.home_fab_retry});
  end

  function automatic int grants_to(int agent, longint cutoff = -1);
    int n;
    n = 0;
    foreach (retry_seen[i])
    if (retry_seen[i].msg.opcode == RTY_CREDIT_GRANT && int'(retry_seen[i].msg.tgt) == agent &&
        (cutoff < 0 || retry_seen[i].cycle < cutoff))
      n++;
    return n;
  endfunction

  // Class named on the retry path: an I/O agent's reads wait as a class of their own
  function automatic req_class_e retry_class(req_opcode_e opcode);
    if (opcode == REQ_IO_READ) return CLS_IO_READ;
    return class_of(opcode);
  endfunction

  function automatic void expect_retry_classes(int rec, string what);
    foreach (retry_seen[i]) begin
      if (int'(retry_seen[i].msg.tgt) != req_log[rec].agent) continue;
      if (retry_seen[i].msg.opcode == RTY_RETRY_ACK && retry_seen[i].msg.txn != req_log[rec].txn)
        continue;
      if (retry_seen[i].msg.opcode == RTY_CREDIT_GRANT &&
          req_log[rec].opcode inside {REQ_IO_WRITE, REQ_IO_WRITE_PARTIAL})
        continue;
      tb_check(retry_seen[i].msg.cls == retry_class(req_log[rec].opcode), $sformatf(
               "%s: %s to agent %0d names class %0d for its %s, expected %0d",
               what,
               retry_seen[i].msg.opcode.name(),
               req_log[rec].agent,
               retry_seen[i].msg.cls,
               req_log[rec].opcode.name(),
               retry_class(
                   req_log[rec].opcode
               )
               ));
    end
  endfunction

  // Records
  function automatic int find_rec(int agent, line_addr_t line_addr, int first);
    for (int i = first; i < req_log.size(); i++)
    if (req_log[i].agent == agent && req_log[i].line_addr == line_addr) return i;
    return -1;
  endfunction

  // The record of a request once its agent has issued it, or -1 after ISSUE_WAIT cycles
  task automatic wait_rec(int agent, line_addr_t line_addr, int first, output int rec);
    rec = find_rec(agent, line_addr, first);
    for (int c = 0; c < ISSUE_WAIT && rec < 0; c++) begin
      @(posedge clk);
      rec = find_rec(agent, line_addr, first);
    end
    tb_check(rec >= 0, $sformatf("agent %0d did not issue its request for line %h", agent, line_addr
             ));
  endtask

  function automatic int done_since(int first);
    int n;
    n = 0;
    for (int i = first; i < req_log.size(); i++) if (req_log[i].done) n++;
    return n;
  endfunction

  // Wait until target requests from first on are done, false after budget cycles
  task automatic wait_done(int first, int target, int budget, output bit ok);
    int waited;
    waited = 0;
    while (done_since(
        first
    ) < target && waited < budget) begin
      @(posedge clk);
      waited++;
    end
    ok = done_since(first) >= target;
  endtask

  // Shared pool
  // The caching agents' reads of fresh lines take every shared entry and keep it, because the
  // fabric holds their COMP_ACKs until the test lets them go
  task automatic fill_shared(int set_base, output bit ok);
    int first;
    tb_top.u_fabric.comp_ack_hold = 1;
    tb_top.u_fabric.comp_ack_pass = 0;
    first = req_log.size();
    for (int i = 0; i < int'(POOL_SHARED_SIZE); i++)
      push_req(i % NUM_CACHE_AGENTS, REQ_READ_SHARED, make_line(set_base + i, 6), tb_cycle);
    wait_done(first, int'(POOL_SHARED_SIZE), 5000, ok);
    tb_check(ok, $sformatf(
             "shared entries: %0d of %0d reads granted", done_since(first), POOL_SHARED_SIZE));
    wait_cycles(20);
  endtask

  task automatic release_shared();
    tb_top.u_fabric.comp_ack_hold = 0;
    tb_top.u_fabric.comp_ack_pass = 0;
  endtask

  // Admission beside waiting requests. With the shared entries full, WAITING reads are retried
  // and owed a grant. The retry path is then stalled and FREED entries are freed. With nothing
  // unspent the COH pool can make GRANTABLE grants, the owed ones up to GRANT_CAP. A grant made
  // now waits on the path, but it claims one entry and is unspent, so it lowers the room and the
  // grants still to make alike. Exactly ADMITTED new reads must be admitted (two at the full size
  // and three at the small one), and the next one must wait for a RETRY_ACK.
  task automatic t_admit_beside(output string reason);
    int first;
    int waiting_recs[WAITING];
    int rec;
    bit ok;
    line_addr_t new_line;
    reason = "";

    fill_shared(300, ok);
    if (!ok) begin
      reason = "the shared entries did not fill";
      release_shared();
      return;
    end

    // retried reads, one per agent, each owed a grant
    first = req_log.size();
    for (int w = 0; w < WAITING; w++) push_req(w, REQ_READ_SHARED, make_line(700 + w, 6), tb_cycle);
    for (int w = 0; w < WAITING; w++) begin
      int waited;
      wait_rec(w, make_line(700 + w, 6), first, waiting_recs[w]);
      if (waiting_recs[w] < 0) begin
        reason = "a waiting read was not issued";
        release_shared();
        return;
      end
      waited = 0;
      while (req_log[waiting_recs[w]].retries == 0 && waited < 1000) begin
        @(posedge clk);
        waited++;
      end
      tb_check(req_log[waiting_recs[w]].retries == 1 && !req_log[waiting_recs[w]].done, $sformatf(
               "admit_beside: waiting read of agent %0d has %0d retries and done %0d with the shared entries full",
               w,
               req_log[waiting_recs[w]].retries,
               req_log[waiting_recs[w]].done
               ));
    end
    wait_cycles(20);

    // stall the retry path, then free FREED entries
    knob_fab_retry_ready_pct = 0;
    wait_cycles(4);
    tb_top.u_fabric.comp_ack_pass = FREED;
    while (tb_top.u_fabric.comp_ack_pass > 0) @(posedge clk);
    wait_cycles(100);
    tb_check(grants_to(0) + grants_to(1) + grants_to(2) == 0,
             "admit_beside: a CREDIT_GRANT went out on the stalled retry path");

    // new reads from agents that wait for nothing: the first ADMITTED are admitted
    for (int n = 0; n <= ADMITTED; n++) begin
      int agent;
      agent = 8 + n;
      new_line = make_line(720 + n, 6);
      first = req_log.size();
      push_req(agent, REQ_READ_SHARED, new_line, tb_cycle);
      wait_rec(agent, new_line, first, rec);
      if (rec < 0) begin
        reason = "a new read was not issued";
        release_shared();
        return;
      end
      for (int c = 0; c < ADMIT_WAIT && !req_log[rec].done; c++) @(posedge clk);
      if (n < ADMITTED) begin
        tb_check(req_log[rec].done && req_log[rec].retries == 0, $sformatf(
                 "admit_beside: read %0d of agent %0d not admitted within %0d cycles with %0d free entries and %0d grants to make",
                 n,
                 agent,
                 ADMIT_WAIT,
                 FREED - n,
                 GRANTABLE
                 ));
        if (!req_log[rec].done && reason == "")
          reason = $sformatf(
              "read %0d not admitted with %0d free entries and %0d grants to make",
              n,
              FREED - n,
              GRANTABLE
          );
      end else begin
        // the room now covers only the grants the pool can make: this read waits at its queue
        // head for the retry path and then gets a RETRY_ACK
        tb_check(!req_log[rec].done, $sformatf(
                 "admit_beside: read of agent %0d admitted with %0d free entries and %0d grants to make",
                 agent,
                 FREED - ADMITTED,
                 GRANTABLE
                 ));
        if (req_log[rec].done && reason == "")
          reason = $sformatf(
              "read admitted with %0d free entries and %0d grants to make",
              FREED - ADMITTED,
              GRANTABLE
          );
        knob_fab_retry_ready_pct = 100;
        for (int c = 0; c < ADMIT_WAIT && req_log[rec].retries == 0; c++) @(posedge clk);
        tb_check(req_log[rec].retries == 1, $sformatf(
                 "admit_beside: read of agent %0d got %0d RETRY_ACKs once the retry path ran",
                 agent,
                 req_log[rec].retries
                 ));
      end
    end
    knob_fab_retry_ready_pct = 100;

    // every retried read is granted once and served
    release_shared();
    wait_idle();
    for (int w = 0; w < WAITING; w++)
      tb_check(
          req_log[waiting_recs[w]].done && req_log[waiting_recs[w]].retries == 1 &&
                   req_log[waiting_recs[w]].sends == 2,
          $sformatf(
          "admit_beside: waiting read of agent %0d sent %0d times after %0d retries",
          w,
          req_log[waiting_recs[w]].sends,
          req_log[waiting_recs[w]].retries
          ));
    for (int a = 0; a < NUM_CACHE_AGENTS; a++)
      tb_check(grants_to(a) == retries_of(a), $sformatf(
               "admit_beside: agent %0d got %0d CREDIT_GRANTs for %0d RETRY_ACKs",
               a,
               grants_to(
                   a
               ),
               retries_of(
                   a
               )
               ));
  endtask

  function automatic int retries_of(int agent);
    int n;
    n = 0;
    foreach (retry_seen[i])
    if (retry_seen[i].msg.opcode == RTY_RETRY_ACK && int'(retry_seen[i].msg.tgt) == agent) n++;
    return n;
  endfunction

  // The I/O write reserve against retried reads of the same agent. The shared entries are held
  // by the caching agents' reads. I/O agent 16 opens its whole window of writes with write
  // HELD_WRITE held in the fabric and the data of the write before it held in the agent, so the
  // writes after the held one wait for it in the agent's reserve. Two reads of the agent are
  // then retried, the second of a line whose memory answers late. When the write before the
  // held one completes, its reserved entry must serve the writes only: the last write of the
  // window and then the held write are accepted on arrival, every write finishes while the
  // shared entries are still held, and the reads are granted only once shared entries free.
  task automatic t_io_write_reserve(output string reason);
    int window;
    int writes;
    int first;
    int write_first;
    int write_recs[$];
    int read_recs[2];
    line_addr_t read_lines[2];
    bit ok;
    reason = "";
    window = int'(wf_cfg_pkg::IO_WRITE_WINDOW);
    writes = HELD_WRITE + window;

    fill_shared(1000, ok);
    if (!ok) begin
      reason = "the shared entries did not fill";
      release_shared();
      return;
    end

    // w0 up to the last write the window allows while the held write and the one before it are
    // open. The agent takes its commands in order, so the last write of the window is pushed
    // after the reads.
    tb_top.u_fabric.req_hold_seq[IO_AGENT] = HELD_WRITE;
    tb_top.g_io[0].u_agent.hold_pull_seq = HELD_WRITE - 1;
    write_first = req_log.size();
    for (int w = 0; w < writes - 1; w++)
      push_req(IO_AGENT, REQ_IO_WRITE, make_line(1200 + w, 6), tb_cycle);
    for (int w = 0; w < writes - 1; w++) begin
      int rec;
      wait_rec(IO_AGENT, make_line(1200 + w, 6), write_first, rec);
      if (rec < 0) begin
        reason = $sformatf("I/O write %0d was not issued", w);
        release_io_holds();
        release_shared();
        return;
      end
      write_recs.push_back(rec);
    end
    wait_cycles(200);
    for (int w = 0; w < writes - 1; w++)
      tb_check(
          req_log[write_recs[w]].done == (w < HELD_WRITE - 1) &&
                   req_log[write_recs[w]].retries == 0 &&
                   req_log[write_recs[w]].sends == ((w == HELD_WRITE) ? 0 : 1),
          $sformatf(
          "io_write_reserve: write %0d sent %0d times, retried %0d, done %0d before the reads",
          w,
          req_log[write_recs[w]].sends,
          req_log[write_recs[w]].retries,
          req_log[write_recs[w]].done
          ));

    // the agent's reads are retried, the second reads a line whose memory answers late
    first = req_log.size();
    for (int r = 0; r < 2; r++) begin
      read_lines[r] = make_line(1300 + r, 6);
      if (r == 1) tb_top.u_mem.read_latency_next[read_lines[r]] = SLOW_READ_LATENCY;
      push_req(IO_AGENT, REQ_IO_READ, read_lines[r], tb_cycle);
      wait_rec(IO_AGENT, read_lines[r], first, read_recs[r]);
      if (read_recs[r] < 0) begin
        reason = "an I/O read was not issued";
        release_io_holds();
        release_shared();
        return;
      end
      for (
          int c = 0;
          c < ADMIT_WAIT && req_log[read_recs[r]].retries == 0 && !req_log[read_recs[r]].done;
          c++
      )
      @(posedge clk);
      wait_cycles(100);
    end
    for (int r = 0; r < 2; r++)
      tb_check(req_log[read_recs[r]].retries == 1 && !req_log[read_recs[r]].done, $sformatf(
               "io_write_reserve: I/O read %0d retried %0d times and done %0d with the shared entries full",
               r,
               req_log[read_recs[r]].retries,
               req_log[read_recs[r]].done
               ));

    // the write before the held one completes and the last write of the window follows
    tb_top.g_io[0].u_agent.hold_pull_seq = -1;
    push_req(IO_AGENT, REQ_IO_WRITE, make_line(1200 + writes - 1, 6), tb_cycle);
    begin
      int rec;
      wait_rec(IO_AGENT, make_line(1200 + writes - 1, 6), write_first, rec);
      if (rec < 0) begin
        reason = "the last write of the window was not issued";
        release_io_holds();
        release_shared();
        return;
      end
      write_recs.push_back(rec);
    end
    wait_cycles(200);
    tb_check(req_log[write_recs[HELD_WRITE-1]].done, $sformatf(
             "io_write_reserve: write %0d not done once its data was sent", HELD_WRITE - 1));
    tb_check(req_log[write_recs[writes-1]].sends == 1 && req_log[write_recs[writes-1]].retries == 0,
             $sformatf(
             "io_write_reserve: last write of the window sent %0d times after %0d retries",
             req_log[write_recs[writes-1]].sends,
             req_log[write_recs[writes-1]].retries
             ));

    // the held write arrives and every write finishes with the shared entries still held
    tb_top.u_fabric.req_hold_seq[IO_AGENT] = -1;
    for (int c = 0; c < 3000 && done_since(write_recs[0]) < writes; c++) @(posedge clk);
    tb_check(
        req_log[write_recs[HELD_WRITE]].sends == 1 && req_log[write_recs[HELD_WRITE]].retries == 0,
        $sformatf(
        "io_write_reserve: held write sent %0d times after %0d retries",
        req_log[write_recs[HELD_WRITE]].sends,
        req_log[write_recs[HELD_WRITE]].retries
        ));
    for (int w = 0; w < writes; w++)
      tb_check(req_log[write_recs[w]].done, $sformatf(
               "io_write_reserve: write %0d not done while the shared entries are held", w));
    if (req_log[write_recs[HELD_WRITE]].retries != 0)
      reason = $sformatf("held write retried %0d times", req_log[write_recs[HELD_WRITE]].retries);
    else if (!req_log[write_recs[writes-1]].done)
      reason = "the writes did not finish while the shared entries were held";

    // agent 16 is granted only once shared entries free
    tb_check(grants_to(IO_AGENT) == 0, $sformatf(
             "io_write_reserve: %0d CREDIT_GRANTs to agent %0d while the shared entries were full",
             grants_to(
                 IO_AGENT
             ),
             IO_AGENT
             ));
    release_shared();
    wait_idle();
    for (int r = 0; r < 2; r++) begin
      tb_check(
          req_log[read_recs[r]].done && req_log[read_recs[r]].retries == 1 &&
                   req_log[read_recs[r]].sends == 2,
          $sformatf(
          "io_write_reserve: I/O read %0d sent %0d times after %0d retries, done %0d",
          r,
          req_log[read_recs[r]].sends,
          req_log[read_recs[r]].retries,
          req_log[read_recs[r]].done
          ));
      expect_retry_classes(read_recs[r], "io_write_reserve");
    end
    tb_check(grants_to(IO_AGENT) == 2, $sformatf(
             "io_write_reserve: agent %0d got %0d CREDIT_GRANTs for its two retried reads",
             IO_AGENT,
             grants_to(
                 IO_AGENT
             )
             ));
  endtask

  // Retry counters of a window. The caching agents' reads hold every shared entry, so the reads
  // of both I/O agents and a few more coherent reads are each retried once, and once the entries
  // are released every one of them is granted and served. The window counters count at the
  // ports, and each retry class must show what its agents took.
  localparam int WINDOW_IO_READS = 8;
  localparam int WINDOW_COH_READS = 4;

  task automatic t_retry_window_io(output string reason);
    longint io_acks_before[NUM_RETRY_CLS];
    longint io_grants_before[NUM_RETRY_CLS];
    longint taken_acks[NUM_RETRY_CLS];
    longint taken_grants[NUM_RETRY_CLS];
    int first;
    int extra;
    bit ok;
    reason = "";
    foreach (io_acks_before[c]) begin
      io_acks_before[c] = tb_top.g_io[0].u_agent.retry_acks_taken[c] +
          tb_top.g_io[1].u_agent.retry_acks_taken[c];
      io_grants_before[c] = tb_top.g_io[0].u_agent.grants_taken[c] +
          tb_top.g_io[1].u_agent.grants_taken[c];
    end
    tb_top.u_bw_counters.clear();
    tb_top.u_bw_counters.counting = 1;
    first = req_log.size();

    fill_shared(300, ok);
    if (!ok) begin
      reason = "the shared entries did not fill";
      release_shared();
      return;
    end

    // reads beyond the shared entries
    extra = req_log.size();
    for (int i = 0; i < WINDOW_IO_READS; i++)
      push_req(IO_AGENT + i % NUM_IO_AGENTS, REQ_IO_READ, make_line(740 + i, 6), tb_cycle);
    for (int i = 0; i < WINDOW_COH_READS; i++)
      push_req(i, REQ_READ_SHARED, make_line(760 + i, 6), tb_cycle);
    for (int c = 0; c < ADMIT_WAIT && done_since(extra) == 0; c++) @(posedge clk);
    tb_check(done_since(extra) == 0, "retry_window_io: a read was served with the shared entries held");
    release_shared();
    wait_idle();
    tb_top.u_bw_counters.counting = 0;
    tb_top.u_bw_counters.report("retry_window_io");

    // what the agents took: the caching agents' retries from their records, the I/O agents'
    // retry-path messages from their own counts
    foreach (taken_acks[c]) begin
      taken_acks[c] = 0;
      taken_grants[c] = 0;
    end
    for (int r = first; r < req_log.size(); r++)
      if (req_log[r].agent < NUM_CACHE_AGENTS)
        taken_acks[int'(retry_class(req_log[r].opcode))] += req_log[r].retries;
    for (int c = int'(CLS_IO); c <= int'(CLS_IO_READ); c++) begin
      taken_acks[c] = tb_top.g_io[0].u_agent.retry_acks_taken[c] +
          tb_top.g_io[1].u_agent.retry_acks_taken[c] - io_acks_before[c];
      taken_grants[c] = tb_top.g_io[0].u_agent.grants_taken[c] +
          tb_top.g_io[1].u_agent.grants_taken[c] - io_grants_before[c];
    end
    $display(
        "MEASURE retry_window_io agents took RETRY_ACK victim %0d, coh %0d, io %0d, io_read %0d, and CREDIT_GRANT io %0d, io_read %0d",
        taken_acks[CLS_VICTIM], taken_acks[CLS_COH], taken_acks[CLS_IO], taken_acks[CLS_IO_READ],
        taken_grants[CLS_IO], taken_grants[CLS_IO_READ]);

    tb_check(done_since(first) == req_log.size() - first, $sformatf(
             "retry_window_io: %0d of %0d requests done", done_since(first), req_log.size() - first));
    tb_check(taken_acks[CLS_IO_READ] == WINDOW_IO_READS && taken_acks[CLS_COH] == WINDOW_COH_READS,
             $sformatf(
             "retry_window_io: the agents took %0d RETRY_ACKs for %0d I/O reads and %0d for %0d coherent reads",
             taken_acks[CLS_IO_READ], WINDOW_IO_READS, taken_acks[CLS_COH], WINDOW_COH_READS));
    for (int c = 0; c < NUM_RETRY_CLS; c++)
      tb_check(tb_top.u_bw_counters.retry_acks[c] == taken_acks[c], $sformatf(
               "retry_window_io: %0d RETRY_ACKs of class %0d counted at the port, the agents took %0d",
               tb_top.u_bw_counters.retry_acks[c], c, taken_acks[c]));
    for (int c = int'(CLS_IO); c <= int'(CLS_IO_READ); c++)
      tb_check(tb_top.u_bw_counters.credit_grants[c] == taken_grants[c], $sformatf(
               "retry_window_io: %0d CREDIT_GRANTs of class %0d counted at the port, the I/O agents took %0d",
               tb_top.u_bw_counters.credit_grants[c], c, taken_grants[c]));
    tb_check(tb_top.u_bw_counters.credit_grants[CLS_COH] == tb_top.u_bw_counters.retry_acks[CLS_COH],
             $sformatf("retry_window_io: %0d CREDIT_GRANTs for %0d coherent RETRY_ACKs",
                       tb_top.u_bw_counters.credit_grants[CLS_COH],
                       tb_top.u_bw_counters.retry_acks[CLS_COH]));
  endtask

  function automatic void release_io_holds();
    tb_top.u_fabric.req_hold_seq[IO_AGENT] = -1;
    tb_top.g_io[0].u_agent.hold_pull_seq   = -1;
  endfunction

  // Retry hold and grant cap
  localparam int FREE_AFTER = 2;
  localparam int FREE_WAIT = 100;
  localparam int HOLD_LONG = 4 * RETRY_HOLD;
  localparam int CAP_RETRIED = 12;
  localparam int CAP_NEW = 6;
  localparam int CAP_HELD = 1000;

  function automatic int done_of(int recs[$]);
    int n;
    n = 0;
    foreach (recs[i]) if (req_log[recs[i]].done) n++;
    return n;
  endfunction

  function automatic int retries_since(int recs[$]);
    int n;
    n = 0;
    foreach (recs[i]) n += req_log[recs[i]].retries;
    return n;
  endfunction

  function automatic int grants_of(req_class_e cls, int agent = -1, longint after = -1);
    int n;
    n = 0;
    foreach (retry_seen[i])
    if (retry_seen[i].msg.opcode == RTY_CREDIT_GRANT && retry_seen[i].msg.cls == cls &&
        (agent < 0 || int'(retry_seen[i].msg.tgt) == agent) && retry_seen[i].cycle > after)
      n++;
    return n;
  endfunction

  // Cycle of the first RETRY_ACK of a request, or -1
  function automatic longint retry_ack_cycle(int rec);
    foreach (retry_seen[i])
    if (retry_seen[i].msg.opcode == RTY_RETRY_ACK &&
        int'(retry_seen[i].msg.tgt) == req_log[rec].agent &&
        retry_seen[i].msg.txn == req_log[rec].txn &&
        retry_seen[i].cycle >= req_log[rec].first_send_cycle)
      return retry_seen[i].cycle;
    return -1;
  endfunction

  // Issue a request (a Victim for CMD_EVICT) and wait until it reaches the REQ port
  task automatic send_one(int agent, tb_cmd_e kind, line_addr_t line_addr, output int rec);
    int first;
    first = req_log.size();
    if (kind == CMD_EVICT) push_cmd(agent, CMD_EVICT, line_addr, tb_cycle);
    else push_req(agent, REQ_READ_SHARED, line_addr, tb_cycle);
    wait_rec(agent, line_addr, first, rec);
    if (rec < 0) return;
    for (int c = 0; c < ISSUE_WAIT && req_log[rec].sends == 0; c++) @(posedge clk);
    tb_check(req_log[rec].sends != 0, $sformatf(
             "agent %0d %s line %h never reached the home", agent, req_log[rec].opcode.name(),
             line_addr));
    if (req_log[rec].sends == 0) rec = -1;
  endtask

  // Let n held COMP_ACKs reach the home; freed is the cycle the last one arrives
  task automatic free_entries(int n, output longint freed);
    tb_top.u_fabric.comp_ack_pass = n;
    for (int c = 0; c < FREE_WAIT && tb_top.u_fabric.comp_ack_pass > 0; c++) @(posedge clk);
    tb_check(tb_top.u_fabric.comp_ack_pass == 0, $sformatf(
             "%0d of %0d held COMP_ACKs did not reach the home", tb_top.u_fabric.comp_ack_pass, n));
    freed = tb_cycle + 1;
  endtask

  task automatic expect_active(int expected, string what);
    int active;
    tb_top.u_tests.u_ext.u_ras.read_active(active);
    tb_check(active == expected, $sformatf("%s: STATUS.ACTIVE reads %0d, expected %0d", what,
                                           active, expected));
  endtask

  function automatic void release_holds();
    tb_top.u_fabric.comp_ack_hold = 0;
    tb_top.u_fabric.comp_ack_pass = 0;
    foreach (tb_top.u_fabric.wr_data_hold[a]) tb_top.u_fabric.wr_data_hold[a] = 0;
    foreach (tb_top.u_fabric.resend_hold[c]) tb_top.u_fabric.resend_hold[c] = 0;
  endfunction

  // With every entry of the caching agents held (the count is checked on STATUS.ACTIVE), one
  // request is sent and followed until hold_cycles past its arrival at the home. A request that
  // never arrives gives up the test, and rec is then negative.
  task automatic send_held(string what, int held_entries, string which, int agent, tb_cmd_e kind,
                           line_addr_t line_addr, int hold_cycles, output int rec,
                           output longint arrived, inout string reason);
    expect_active(held_entries, what);
    send_one(agent, kind, line_addr, rec);
    if (rec < 0) begin
      reason = {"the ", which, " request was not sent"};
      release_holds();
      return;
    end
    arrived = req_log[rec].first_send_cycle;
    while (tb_cycle < arrived + hold_cycles) @(posedge clk);
  endtask

  // A VICTIM or COH head that finds no entry waits RETRY_HOLD cycles for one. Every entry that
  // caching agents may use is held: the shared ones by reads whose COMP_ACKs the fabric keeps
  // back and, for the Victims, the reserve by dirty Victims whose WR_DATA it keeps back. The first
  // request (a ReadShared, or a VICTIM_DIRTY in retry_hold_victim) finds an entry freed by one
  // COMP_ACK let through FREE_AFTER cycles after its arrival, and must be accepted with no
  // RETRY_ACK. The second finds none for HOLD_LONG cycles and must get its RETRY_ACK no earlier
  // than RETRY_HOLD cycles after arrival, then a grant once the next COMP_ACK goes, and complete.
  task automatic t_retry_hold(string name, bit victim, output string reason);
    int held[$];
    int recs[2];
    int agents[2];
    line_addr_t lines[2];
    tb_cmd_e kind;
    int held_entries;
    int first;
    int idx;
    int plug;
    longint arrived;
    longint freed;
    longint retried_at;
    bit ok;
    reason = "";
    kind = victim ? CMD_EVICT : CMD_REQ;
    held_entries = int'(POOL_SHARED_SIZE) + (victim ? int'(RSV_VICTIM) : 0);
    for (int k = 0; k < 2; k++) begin
      agents[k] = victim ? int'(RSV_VICTIM) + k : k;
      lines[k] = make_line(victim ? 1600 + int'(RSV_VICTIM) + k : 1700 + k, 6);
    end

    // Victims: the reserve held by dirty Victims that wait for their data
    if (victim) begin
      for (int a = 0; a < int'(RSV_VICTIM) + 2; a++) begin
        do_req(a, REQ_READ_UNIQUE, make_line(1600 + a, 6), idx);
        store_now(a, make_line(1600 + a, 6));
      end
      first = req_log.size();
      for (int a = 0; a < int'(RSV_VICTIM); a++) begin
        tb_top.u_fabric.wr_data_hold[a] = 1;
        push_cmd(a, CMD_EVICT, make_line(1600 + a, 6), tb_cycle);
      end
      for (int a = 0; a < int'(RSV_VICTIM); a++) begin
        wait_rec(a, make_line(1600 + a, 6), first, idx);
        if (idx < 0) begin
          reason = "a Victim of the reserve was not issued";
          release_holds();
          return;
        end
        held.push_back(idx);
      end
      wait_cycles(100);
      foreach (held[i])
        tb_check(req_log[held[i]].sends == 1 && req_log[held[i]].retries == 0 &&
                 !req_log[held[i]].done, $sformatf(
                 "%s: Victim of agent %0d for the reserve sent %0d times, retried %0d, done %0d",
                 name, req_log[held[i]].agent, req_log[held[i]].sends, req_log[held[i]].retries,
                 req_log[held[i]].done));
    end

    fill_shared(300, ok);
    if (!ok) begin
      reason = "the shared entries did not fill";
      release_holds();
      return;
    end

    // an entry frees FREE_AFTER cycles after the first request arrives
    send_held({name, ", every entry of the caching agents held"}, held_entries, "first", agents[0],
              kind, lines[0], FREE_AFTER, recs[0], arrived, reason);
    if (recs[0] < 0) return;
    free_entries(1, freed);
    $display("MEASURE %s COMP_ACK that frees an entry reached the home %0d cycles after the %s",
             name, freed - arrived, req_log[recs[0]].opcode.name());
    tb_check(freed < arrived + RETRY_HOLD, $sformatf(
             "%s: the entry was freed %0d cycles after the arrival, not within the hold of %0d",
             name, freed - arrived, RETRY_HOLD));
    for (int c = 0; c < HOLD_LONG + ADMIT_WAIT && !req_log[recs[0]].done; c++) @(posedge clk);
    tb_check(req_log[recs[0]].done && req_log[recs[0]].retries == 0 && req_log[recs[0]].sends == 1,
             $sformatf(
             "%s: %s of agent %0d, with an entry freed %0d cycles after its arrival, sent %0d times, retried %0d, done %0d",
             name, req_log[recs[0]].opcode.name(), agents[0], freed - arrived,
             req_log[recs[0]].sends, req_log[recs[0]].retries, req_log[recs[0]].done));
    if (req_log[recs[0]].retries != 0)
      reason = $sformatf("%s retried although an entry freed %0d cycles after its arrival",
                         req_log[recs[0]].opcode.name(), freed - arrived);
    wait_cycles(20);

    // A Victim gives its entry back once done, so a read whose COMP_ACK stays held takes it again
    if (victim) begin
      send_one(FILLER, CMD_REQ, make_line(1690, 6), plug);
      for (int c = 0; c < ADMIT_WAIT && plug >= 0 && !req_log[plug].done; c++) @(posedge clk);
      tb_check(plug >= 0 && req_log[plug].done && req_log[plug].retries == 0, $sformatf(
               "%s: the read that takes the first Victim's entry was not accepted at once", name));
      wait_cycles(20);
    end

    // no entry frees for HOLD_LONG cycles after the second request arrives
    send_held({name, ", after the first request"}, held_entries, "second", agents[1], kind,
              lines[1], HOLD_LONG, recs[1], arrived, reason);
    if (recs[1] < 0) return;
    retried_at = retry_ack_cycle(recs[1]);
    $display("MEASURE %s RETRY_ACK %0d cycles after the %s arrived (hold %0d)", name,
             (retried_at < 0) ? -1 : retried_at - arrived, req_log[recs[1]].opcode.name(),
             RETRY_HOLD);
    tb_check(retried_at >= arrived + RETRY_HOLD && req_log[recs[1]].retries == 1 &&
             !req_log[recs[1]].done, $sformatf(
             "%s: %s of agent %0d with no entry free got RETRY_ACK %0d cycles after its arrival (at least %0d), retried %0d, done %0d",
             name, req_log[recs[1]].opcode.name(), agents[1],
             (retried_at < 0) ? -1 : retried_at - arrived, RETRY_HOLD, req_log[recs[1]].retries,
             req_log[recs[1]].done));
    if (reason == "" && retried_at < 0)
      reason = $sformatf("no RETRY_ACK within %0d cycles with no entry free", HOLD_LONG);
    else if (reason == "" && retried_at < arrived + RETRY_HOLD)
      reason = $sformatf("RETRY_ACK %0d cycles after arrival, hold %0d", retried_at - arrived,
                         RETRY_HOLD);

    // the next entry that frees is granted to it
    free_entries(1, freed);
    for (int c = 0; c < ADMIT_WAIT && !req_log[recs[1]].done; c++) @(posedge clk);
    tb_check(req_log[recs[1]].done && req_log[recs[1]].retries == 1 &&
             req_log[recs[1]].sends == 2 &&
             grants_of(class_of(req_log[recs[1]].opcode), agents[1], retried_at) == 1, $sformatf(
             "%s: retried %s of agent %0d sent %0d times, %0d grants, done %0d once an entry freed",
             name, req_log[recs[1]].opcode.name(), agents[1], req_log[recs[1]].sends,
             grants_of(class_of(req_log[recs[1]].opcode), agents[1], retried_at),
             req_log[recs[1]].done));

    release_holds();
    wait_idle();
  endtask

  // A retry pool keeps at most GRANT_CAP grants unspent. With the shared entries held by reads
  // whose COMP_ACKs the fabric keeps back, CAP_RETRIED ReadShared requests are retried, and the
  // fabric holds back every granted COH resend. GRANT_CAP + CAP_NEW entries are then freed:
  // exactly GRANT_CAP grants may go out, CAP_NEW new ReadShared requests must be accepted into the
  // entries left, and no further grant may go out for CAP_HELD cycles. Once the resends and the
  // COMP_ACKs go, every request completes, each retried one after one grant.
  task automatic t_grant_cap(output string reason);
    int retried[$];
    int fresh[$];
    int first;
    int rec;
    int grants;
    int waited;
    longint freed;
    bit all_retried;
    bit ok;
    reason = "";

    fill_shared(300, ok);
    if (!ok) begin
      reason = "the shared entries did not fill";
      release_holds();
      return;
    end

    // ReadShared requests beyond the shared entries, each retried and owed a grant
    tb_top.u_fabric.resend_hold[CLS_COH] = 1;
    first = req_log.size();
    for (int i = 0; i < CAP_RETRIED; i++)
      push_req(i, REQ_READ_SHARED, make_line(800 + i, 6), tb_cycle);
    for (int i = 0; i < CAP_RETRIED; i++) begin
      wait_rec(i, make_line(800 + i, 6), first, rec);
      if (rec < 0) begin
        reason = "a retried read was not issued";
        release_holds();
        return;
      end
      retried.push_back(rec);
    end
    all_retried = 0;
    waited = 0;
    while (!all_retried && waited < CAP_RETRIED * (RETRY_HOLD + 16) + ADMIT_WAIT) begin
      @(posedge clk);
      waited++;
      all_retried = 1;
      foreach (retried[i]) if (req_log[retried[i]].retries == 0) all_retried = 0;
    end
    foreach (retried[i])
      tb_check(req_log[retried[i]].retries == 1 && !req_log[retried[i]].done, $sformatf(
               "grant_cap: ReadShared of agent %0d retried %0d times, done %0d with the shared entries held",
               req_log[retried[i]].agent, req_log[retried[i]].retries, req_log[retried[i]].done));
    tb_check(grants_of(CLS_COH) == 0, $sformatf(
             "grant_cap: %0d COH grants with the shared entries held", grants_of(CLS_COH)));

    // entries free: GRANT_CAP of them are granted, and the rest stay unclaimed
    free_entries(GRANT_CAP + CAP_NEW, freed);
    wait_cycles(200);
    grants = grants_of(CLS_COH);
    $display("MEASURE grant_cap %0d COH grants with %0d owed, %0d entries freed and the resends held (cap %0d)",
             grants, CAP_RETRIED, GRANT_CAP + CAP_NEW, GRANT_CAP);
    tb_check(grants == GRANT_CAP, $sformatf(
             "grant_cap: %0d COH grants with the resends held and %0d entries freed, expected the cap of %0d",
             grants, GRANT_CAP + CAP_NEW, GRANT_CAP));
    if (grants > GRANT_CAP) reason = $sformatf("%0d COH grants unspent, cap %0d", grants, GRANT_CAP);

    // new ReadShared requests take the entries that the capped pool leaves unclaimed
    first = req_log.size();
    for (int n = 0; n < CAP_NEW; n++)
      push_req(CAP_RETRIED + n % (NUM_CACHE_AGENTS - CAP_RETRIED), REQ_READ_SHARED,
               make_line(820 + n, 6), tb_cycle);
    for (int n = 0; n < CAP_NEW; n++) begin
      wait_rec(CAP_RETRIED + n % (NUM_CACHE_AGENTS - CAP_RETRIED), make_line(820 + n, 6), first,
               rec);
      if (rec < 0) begin
        reason = "a new read was not issued";
        release_holds();
        return;
      end
      fresh.push_back(rec);
    end
    for (int c = 0; c < ADMIT_WAIT && done_of(fresh) < CAP_NEW; c++) @(posedge clk);
    foreach (fresh[i])
      tb_check(req_log[fresh[i]].done && req_log[fresh[i]].retries == 0, $sformatf(
               "grant_cap: new ReadShared of agent %0d with the COH pool at its cap and entries unclaimed retried %0d times, done %0d",
               req_log[fresh[i]].agent, req_log[fresh[i]].retries, req_log[fresh[i]].done));
    $display("MEASURE grant_cap %0d of %0d new ReadShared accepted without a retry at the cap",
             CAP_NEW - retries_since(fresh), CAP_NEW);
    if (reason == "" && (done_of(fresh) < CAP_NEW || retries_since(fresh) != 0))
      reason = $sformatf("%0d of %0d new reads retried with the COH pool at its cap",
                         retries_since(fresh), CAP_NEW);

    // still no grant beyond the cap while the resends are held
    while (tb_cycle < freed + CAP_HELD) @(posedge clk);
    tb_check(grants_of(CLS_COH) == GRANT_CAP, $sformatf(
             "grant_cap: %0d COH grants %0d cycles after the entries freed with the resends held, expected %0d",
             grants_of(CLS_COH), CAP_HELD, GRANT_CAP));

    // the resends go, then every COMP_ACK
    tb_top.u_fabric.resend_hold[CLS_COH] = 0;
    wait_cycles(100);
    release_holds();
    wait_idle();
    foreach (retried[i])
      tb_check(req_log[retried[i]].done && req_log[retried[i]].retries == 1 &&
               req_log[retried[i]].sends == 2, $sformatf(
               "grant_cap: retried ReadShared of agent %0d sent %0d times after %0d retries, done %0d",
               req_log[retried[i]].agent, req_log[retried[i]].sends, req_log[retried[i]].retries,
               req_log[retried[i]].done));
    tb_check(grants_of(CLS_COH) == CAP_RETRIED + retries_since(fresh), $sformatf(
             "grant_cap: %0d COH grants for %0d retried requests", grants_of(CLS_COH),
             CAP_RETRIED + retries_since(fresh)));
  endtask

  // MD pending-write metadata
  localparam logic [31:0] INJECT_PWT_META = 32'h400;
  localparam logic [META_W-1:0] PWT_META_FLIP = 24'h00_0003;
  localparam int IRQ_WAIT = 4;

  // INJECT.PWT_META spoils two bits of the metadata word of the next write to enter the
  // pending-write table. In MD the owner's dirty Victim then carries state I with bits 0 and 1
  // inverted on AWUSER, ERR_META names the line and agent 31 and raises the interrupt, and the
  // line's next directory-cache miss broadcasts. SF keeps no such word and nothing changes.
  task automatic t_ras_pwt_meta(output string reason);
    line_addr_t l;
    line_addr_t clean_line;
    logic [META_W-1:0] word;
    logic [31:0] status;
    trk_id_t slot;
    int idx;
    int prior;
    int next_k;
    reason = "";
    reg_write(REG_IRQ_ENABLE, 32'h1 << int'(ERR_META));
    if (tb_variant_md == 0) begin
      l = make_line(1540, 7);
      tb_top.u_tests.u_ext.u_ras.make_modified(1, l, 64'h5057_0000_0000_0001);
      wait_idle();
      tb_top.u_tests.u_ext.u_ras.arm_inject(INJECT_PWT_META, "pending-write metadata in SF");
      tb_top.u_tests.u_ext.u_ras.victim_dirty(1, l, slot);
      tb_top.u_tests.u_ext.u_ras.settle();
      tb_top.u_tests.u_ext.u_ras.expect_mem_poison(l, 2'b00, "pending-write metadata in SF");
      do_req(2, REQ_READ_SHARED, l, idx);
      expect_grant(idx, GS_E, int'(HOME_ID), 0, "pending-write metadata in SF");
      tb_top.u_tests.u_ext.u_ras.settle();
      tb_top.u_tests.expect_no_errors("pending-write metadata in SF");
      tb_check(!tb_top.home_irq, "pending-write metadata in SF: interrupt raised");
      tb_top.u_tests.u_ext.u_ras.expect_active_zero("pending-write metadata in SF");
      return;
    end

    // the owner's dirty Victim is the next write to enter the table
    l = make_md_line(180, 0);
    clean_line = make_md_line(181, 0);
    tb_top.u_tests.u_ext.u_ras.make_modified(1, l, 64'h5057_0000_0000_0001);
    wait_idle();
    tb_top.u_tests.u_ext.u_ras.arm_inject(INJECT_PWT_META, "pending-write metadata");
    tb_top.u_tests.u_md.awuser_bad_lines[l] = 1;
    tb_top.u_tests.u_ext.u_ras.victim_dirty(1, l, slot);
    tb_top.u_tests.u_ext.u_ras.settle();
    tb_check(tb_top.u_tests.u_md.awuser_bad_seen.exists(l), $sformatf(
             "pending-write metadata: no data write of line %h", l));
    word = tb_top.u_tests.u_md.awuser_bad_seen.exists(l) ? tb_top.u_tests.u_md.awuser_bad_seen[l] :
        '0;
    tb_check(word == (tb_top.u_tests.u_md.meta_encode(DIR_I, '0
             ) ^ PWT_META_FLIP) && tb_top.u_tests.u_md.meta_uncorrectable(word), $sformatf(
             "pending-write metadata: AWUSER %h of the Victim's write, expected %h",
             word,
             tb_top.u_tests.u_md.meta_encode(
                 DIR_I, '0
             ) ^ PWT_META_FLIP
             ));
    tb_check(mem_read(l) == golden_read(l), $sformatf(
             "pending-write metadata: line %h holds %h in memory, expected %h",
             l,
             mem_read(
                 l
             ),
             golden_read(
                 l
             )
             ));
    tb_top.u_tests.u_ext.u_ras.expect_mem_poison(l, 2'b00, "pending-write metadata");
    expect_log(ERR_META, 1, l, int'(HOME_ID), 1, 0, "pending-write metadata");
    tb_top.u_tests.expect_no_errors("pending-write metadata", int'(ERR_META));
    expect_reg(REG_IRQ_STATUS, 32'h1 << int'(ERR_META), 32'hFF,
               "pending-write metadata IRQ_STATUS");
    tb_check(tb_top.home_irq, "pending-write metadata: interrupt not raised for ERR_META");
    if (!tb_top.u_tests.u_md.awuser_bad_seen.exists(
            l
        ) || word != (tb_top.u_tests.u_md.meta_encode(
            DIR_I, '0
        ) ^ PWT_META_FLIP))
      reason = $sformatf("AWUSER %h of the Victim's write after INJECT.PWT_META", word);

    // clearing the log drops the interrupt
    reg_write(REG_IRQ_STATUS, 32'h1 << int'(ERR_META));
    wait_cycles(IRQ_WAIT);
    tb_check(!tb_top.home_irq, "pending-write metadata: interrupt still raised after the clear");
    reg_write(REG_IRQ_ENABLE, 32'h0);

    // misses that fill the set push the line out of the directory cache, and its next miss
    // finds the bad word in memory
    next_k = 1;
    for (int k = 0; k < 2 * MD_WAYS; k++) begin
      do_req(FILLER, REQ_READ_SHARED, make_md_line(180, next_k), idx);
      next_k++;
    end
    tb_top.u_tests.u_ext.u_ras.settle();
    tb_top.u_mon.model.meta_bad_lines[l] = 1;
    prior = tb_top.u_tests.u_md.invwb_of(l);
    do_req(2, REQ_READ_SHARED, l, idx);
    tb_top.u_tests.u_md.expect_broadcast(l, prior, "miss on the line written with bad metadata");
    expect_grant(idx, GS_E, int'(HOME_ID), 0, "miss on the line written with bad metadata");
    tb_top.u_tests.u_ext.u_ras.expect_comp_poison(idx, 2'b00,
                                                  "miss on the line written with bad metadata");
    tb_top.u_tests.u_ext.u_ras.settle();
    expect_log(ERR_META, 1, l, 2, 2, 0, "miss on the line written with bad metadata");

    // used up: the next Victim's write carries a good word, which the MD monitor checks
    tb_top.u_tests.u_ext.u_ras.make_modified(3, clean_line, 64'h5057_0000_0000_0002);
    wait_idle();
    tb_top.u_tests.u_ext.u_ras.victim_dirty(3, clean_line, slot);
    tb_top.u_tests.u_ext.u_ras.settle();
    expect_count(ERR_META, 2, "pending-write metadata after the error was used");
    expect_count(ERR_DIR_CE, 0, "pending-write metadata after the error was used");
    tb_top.u_tests.u_ext.u_ras.expect_active_zero("pending-write metadata");
  endtask

  // INJECT.PWT_META taken by a write that waits behind its line's issued write, and a newer
  // write of the line that combines into it. The newer write stores its own word over the bad
  // one, so the combined write goes to AW with a valid word, nothing is logged and the line's
  // next directory-cache miss decides from that word. The writes are dirty write-backs of
  // forwards, which hit the directory cache, and the first write's B is held for 1000 cycles.
  task automatic t_ras_pwt_meta_combine(output string reason);
    line_addr_t l;
    line_addr_t clean_line;
    grant_state_e grant;
    trk_id_t slot;
    int src;
    int acks;
    int idx;
    int word;
    int prior;
    reason = "";
    if (tb_variant_md == 0) begin
      reason = "the test needs the MD variant";
      tb_error($sformatf("ras_pwt_meta_combine: %s", reason));
      return;
    end
    l = make_md_line(184, 0);
    clean_line = make_md_line(186, 0);
    reg_write(REG_IRQ_ENABLE, 32'h1 << int'(ERR_META));

    // first write: issued, its B held
    tb_top.u_tests.u_ext.u_ras.make_modified(1, l, 64'h5057_0000_0000_0011);
    wait_idle();
    knob_axi_b_lat = 1000;
    do_req(2, REQ_READ_SHARED, l, idx);
    expect_grant(idx, GS_S, 1, 0, "pending-write metadata, first write-back");
    tb_top.u_tests.u_ext.u_ras.wait_first_write(l);

    // second write: takes the error and waits for the first write's B
    tb_top.u_tests.u_ext.u_ras.arm_inject(INJECT_PWT_META, "pending-write metadata, combine");
    do_req(1, REQ_UPGRADE, l, idx);
    tb_top.u_tests.u_ext.store_word(1, l, 64'h5057_0000_0000_0012, word);
    do_req(3, REQ_READ_SHARED, l, idx);
    expect_grant(idx, GS_S, 1, 0, "pending-write metadata, second write-back");
    wait_cycles(20);

    // third write: combines into the second
    do_req(1, REQ_UPGRADE, l, idx);
    tb_top.u_tests.u_ext.store_word(1, l, 64'h5057_0000_0000_0013, word);
    do_req(4, REQ_READ_SHARED, l, idx);
    expect_grant(idx, GS_S, 1, 0, "pending-write metadata, third write-back");
    wait_cycles(20);
    tb_check(tb_top.u_tests.u_ext.u_ras.data_writes_of(l) == 1, $sformatf(
             "pending-write metadata, combine: %0d data writes before the first write's B, expected 1",
             tb_top.u_tests.u_ext.u_ras.data_writes_of(l)));
    knob_axi_b_lat = 0;
    tb_top.u_tests.u_ext.u_ras.settle();
    tb_check(tb_top.u_tests.u_ext.u_ras.data_writes_of(l) == 2, $sformatf(
             "pending-write metadata, combine: %0d data writes for three writes of the line, expected 2",
             tb_top.u_tests.u_ext.u_ras.data_writes_of(l)));
    tb_check(mem_read(l) == golden_read(l), $sformatf(
             "pending-write metadata, combine: line %h holds %h in memory, expected %h", l,
             mem_read(l), golden_read(l)));
    tb_top.u_tests.u_ext.u_ras.expect_mem_poison(l, 2'b00, "pending-write metadata, combine");
    tb_top.u_tests.expect_no_errors("pending-write metadata, combine");
    tb_check(!tb_top.home_irq, "pending-write metadata, combine: interrupt raised");

    // the line leaves the directory cache, and its next miss decides from the word in memory
    for (int k = 1; k <= 2 * MD_WAYS; k++) do_req(FILLER, REQ_READ_SHARED, make_md_line(184, k), idx);
    tb_top.u_tests.u_ext.u_ras.settle();
    tb_top.u_tests.u_md.expected_read(5, REQ_READ_UNIQUE, l, grant, src, acks);
    prior = tb_top.u_tests.u_md.invwb_of(l);
    do_req(5, REQ_READ_UNIQUE, l, idx);
    tb_top.u_tests.u_md.expect_no_broadcast(l, prior, "miss after the combined write");
    expect_grant(idx, grant, src, acks, "miss after the combined write");

    // used up: the next Victim's write carries a good word, which the MD monitor checks
    tb_top.u_tests.u_ext.u_ras.make_modified(3, clean_line, 64'h5057_0000_0000_0014);
    wait_idle();
    tb_top.u_tests.u_ext.u_ras.victim_dirty(3, clean_line, slot);
    tb_top.u_tests.u_ext.u_ras.settle();
    tb_top.u_tests.expect_no_errors("pending-write metadata after the combine");
    tb_top.u_tests.u_ext.u_ras.expect_active_zero("pending-write metadata, combine");
  endtask

  // INJECT.PWT_META taken by a metadata writeback: a miss that installs over a dirty
  // directory-cache entry sends the entry's word with bits 0 and 1 inverted, ERR_META names the
  // written line and agent 31, and that line's next miss broadcasts. The fresh-line reads of the
  // filler write no data, so the first writeback of the set is the first write after the arm.
  task automatic t_ras_pwt_meta_writeback(output string reason);
    line_addr_t l;
    line_addr_t written;
    logic [META_W-1:0] word;
    logic [META_W-1:0] expected;
    dir_state_e state;
    agent_vec_t vec;
    longint meta_before;
    int idx;
    int prior;
    int next_k;
    reason = "";
    if (tb_variant_md == 0) begin
      reason = "the test needs the MD variant";
      tb_error($sformatf("ras_pwt_meta_writeback: %s", reason));
      return;
    end
    l = make_md_line(185, 0);
    reg_write(REG_IRQ_ENABLE, 32'h1 << int'(ERR_META));
    do_req(2, REQ_READ_SHARED, l, idx);
    expect_grant(idx, GS_E, int'(HOME_ID), 0, "pending-write metadata, dirty entry");
    tb_top.u_tests.u_ext.u_ras.settle();

    // misses in the set until one writes an entry back
    tb_top.u_tests.u_ext.u_ras.arm_inject(INJECT_PWT_META, "pending-write metadata, writeback");
    tb_top.u_tests.u_md.awuser_bad_meta_allowed = 1;
    meta_before = tb_top.u_tests.u_md.aw_meta_total;
    next_k = 1;
    while (tb_top.u_tests.u_md.aw_meta_total == meta_before && next_k <= 2 * MD_WAYS) begin
      do_req(FILLER, REQ_READ_SHARED, make_md_line(185, next_k), idx);
      next_k++;
    end
    tb_top.u_tests.u_ext.u_ras.settle();
    tb_top.u_tests.u_md.awuser_bad_meta_allowed = 0;
    tb_check(tb_top.u_tests.u_md.aw_meta_total > meta_before, $sformatf(
             "pending-write metadata, writeback: no metadata writeback after %0d misses in the set",
             next_k - 1));
    tb_check(tb_top.u_tests.u_md.awuser_bad_meta_seen.size() == 1, $sformatf(
             "pending-write metadata, writeback: %0d metadata writebacks with a bad word, expected 1",
             tb_top.u_tests.u_md.awuser_bad_meta_seen.size()));
    if (!tb_top.u_tests.u_md.awuser_bad_meta_seen.first(written)) begin
      reason = "no metadata writeback carried the injected error";
      return;
    end
    word = tb_top.u_tests.u_md.awuser_bad_meta_seen[written];
    tb_top.u_mon.model.dir_of(written, state, vec);
    expected = tb_top.u_tests.u_md.meta_encode(state, vec) ^ PWT_META_FLIP;
    tb_check(word == expected && tb_top.u_tests.u_md.meta_uncorrectable(word), $sformatf(
             "pending-write metadata, writeback: AWUSER %h of the writeback of line %h, expected %h",
             word, written, expected));
    expect_log(ERR_META, 1, written, int'(HOME_ID), 1, 0, "pending-write metadata, writeback");
    tb_top.u_tests.expect_no_errors("pending-write metadata, writeback", int'(ERR_META));
    expect_reg(REG_IRQ_STATUS, 32'h1 << int'(ERR_META), 32'hFF,
               "pending-write metadata, writeback IRQ_STATUS");
    tb_check(tb_top.home_irq, "pending-write metadata, writeback: interrupt not raised");
    reg_write(REG_IRQ_STATUS, 32'h1 << int'(ERR_META));

    // the written line's next miss finds the bad word in memory
    tb_top.u_mon.model.meta_bad_lines[written] = 1;
    prior = tb_top.u_tests.u_md.invwb_of(written);
    do_req(3, REQ_READ_SHARED, written, idx);
    tb_top.u_tests.u_md.expect_broadcast(written, prior, "miss on the line written back with bad metadata");
    expect_grant(idx, GS_E, int'(HOME_ID), 0, "miss on the line written back with bad metadata");
    tb_top.u_tests.u_ext.u_ras.settle();
    expect_log(ERR_META, 1, written, 3, 2, 0, "miss on the line written back with bad metadata");

    // used up: the writebacks of another set carry good words, which the MD monitor checks
    do_req(4, REQ_READ_SHARED, make_md_line(187, 0), idx);
    meta_before = tb_top.u_tests.u_md.aw_meta_total;
    for (int k = 1; k <= 2 * MD_WAYS; k++) do_req(FILLER, REQ_READ_SHARED, make_md_line(187, k), idx);
    tb_top.u_tests.u_ext.u_ras.settle();
    tb_check(tb_top.u_tests.u_md.aw_meta_total > meta_before,
             "pending-write metadata, writeback: no writeback in the second set");
    expect_count(ERR_META, 2, "pending-write metadata after the error was used");
    expect_count(ERR_DIR_CE, 0, "pending-write metadata after the error was used");
    tb_top.u_tests.u_ext.u_ras.expect_active_zero("pending-write metadata, writeback");
    if (word != expected) reason = $sformatf("AWUSER %h of the writeback, expected %h", word, expected);
  endtask

  function automatic bit owns(string name);
    return name inside {"admit_beside", "io_write_reserve", "retry_window_io", "ras_pwt_meta",
                        "ras_pwt_meta_combine", "ras_pwt_meta_writeback", "retry_hold",
                        "retry_hold_victim", "grant_cap"};
  endfunction

  function automatic bit configure(string full_name);
    string name;
    name = tb_top.u_tests.base_name(full_name);
    if (!owns(name)) return 0;
    knob_fab_delay_max = 4;
    knob_watchdog = 20000;
    if (name inside {"retry_hold", "retry_hold_victim", "grant_cap"}) begin
      knob_fab_delay_min = 1;
      knob_fab_delay_max = 1;
    end
    return 1;
  endfunction

  task automatic run(string name, output string reason);
    reason = "";
    case (name)
      "admit_beside": t_admit_beside(reason);
      "io_write_reserve": t_io_write_reserve(reason);
      "retry_window_io": t_retry_window_io(reason);
      "ras_pwt_meta": t_ras_pwt_meta(reason);
      "ras_pwt_meta_combine": t_ras_pwt_meta_combine(reason);
      "ras_pwt_meta_writeback": t_ras_pwt_meta_writeback(reason);
      "retry_hold": t_retry_hold(name, 0, reason);
      "retry_hold_victim": t_retry_hold(name, 1, reason);
      "grant_cap": t_grant_cap(reason);
      default: reason = $sformatf("unknown test %s", name);
    endcase
  endtask

  // Dispatch
  `WF_TB_DISPATCH(owns(tb_test_name))

endmodule
