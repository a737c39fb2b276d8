// I/O ordering unit testbench. Two I/O agents number their writes, a fabric model delivers them
// in any order, and a tracker model keeps line chains with coherent requests mixed in. The
// expected links, turns and completions come from the sequence rules of the protocol
// specification, kept in this testbench's own counters.
module tb_wf_io_order;
  import wf_pkg::*;

  localparam int unsigned LINES = 3;
  localparam int unsigned HANG_CYCLES = 400000;
  localparam int unsigned LIVE_BOUND = 3000;

  typedef struct {
    bit valid;
    bit io;
    int agent;
    io_seq_t seq;
    int line;
    bit ordered;
    bit linked;
    bit committed;
    int commit_cycle;
    int ready_cycle;
    int arrive_cycle;
  } entry_t;

  typedef struct {
    int agent;
    io_seq_t seq;
    int line;
  } write_t;

  logic clk;
  logic rst_n;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int cycle = 0;

  logic trk_io_arrive_valid;
  io_arrive_t trk_io_arrive;
  line_addr_t trk_io_arrive_line;
  logic io_trk_link_now;
  logic io_trk_ordered;
  logic io_trk_link_valid;
  trk_id_t io_trk_link_id;
  logic trk_io_link_ready;
  logic io_trk_lookup_now;
  trk_vec_t io_trk_lookup;
  logic dir_io_commit_valid;
  trk_id_t dir_io_commit_id;
  trk_vec_t io_trk_turn;
  logic trk_io_done_valid;
  trk_id_t trk_io_done_id;
  err_evt_t io_ras_err;
  logic ing_buf_wr_valid;
  buf_wr_t ing_buf_wr;
  dat_opcode_e ing_buf_wr_opcode;
  logic buf_ing_wr_ready;
  logic trk_io_wr_valid;
  trk_id_t trk_io_wr_id;
  logic trk_io_wr_taken;
  line_be_t io_mem_wr_be;
  logic io_mem_wr_hold;
  logic inject_be;
  logic io_buf_poison_valid;
  trk_id_t io_buf_poison_slot;
  err_evt_t io_be_ras_err;

  wf_io_order u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .trk_io_arrive_valid(trk_io_arrive_valid),
      .trk_io_arrive      (trk_io_arrive),
      .trk_io_arrive_line (trk_io_arrive_line),
      .io_trk_link_now    (io_trk_link_now),
      .io_trk_ordered     (io_trk_ordered),
      .io_trk_link_valid  (io_trk_link_valid),
      .io_trk_link_id     (io_trk_link_id),
      .trk_io_link_ready  (trk_io_link_ready),
      .io_trk_lookup_now  (io_trk_lookup_now),
      .io_trk_lookup      (io_trk_lookup),
      .dir_io_commit_valid(dir_io_commit_valid),
      .dir_io_commit_id   (dir_io_commit_id),
      .io_trk_turn        (io_trk_turn),
      .trk_io_done_valid  (trk_io_done_valid),
      .trk_io_done_id     (trk_io_done_id),
      .ing_buf_wr_valid   (ing_buf_wr_valid),
      .ing_buf_wr         (ing_buf_wr),
      .ing_buf_wr_opcode  (ing_buf_wr_opcode),
      .buf_ing_wr_ready   (buf_ing_wr_ready),
      .trk_io_wr_valid    (trk_io_wr_valid),
      .trk_io_wr_id       (trk_io_wr_id),
      .trk_io_wr_taken    (trk_io_wr_taken),
      .io_mem_wr_be       (io_mem_wr_be),
      .io_mem_wr_hold     (io_mem_wr_hold),
      .inject_be          (inject_be),
      .io_buf_poison_valid(io_buf_poison_valid),
      .io_buf_poison_slot (io_buf_poison_slot),
      .io_ras_err         (io_ras_err),
      .io_be_ras_err      (io_be_ras_err)
  );

  // Byte-enable errors seen: poisoned slots and logs
  int be_poison_count = 0;
  trk_id_t be_poison_slot;
  int be_err_count = 0;
  err_evt_t be_err_last;

  always @(posedge clk) begin
    if (rst_n && io_buf_poison_valid) begin
      be_poison_count++;
      be_poison_slot = io_buf_poison_slot;
    end
    if (rst_n && (io_be_ras_err.hit != '0)) begin
      be_err_count++;
      be_err_last = io_be_ras_err;
    end
  end

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > HANG_CYCLES) begin
      $display("io_order: %0d passed, %0d failed (timeout)", passed, failed + 1);
      $fatal(1, "io_order testbench hung");
    end
  end

  // Tracker model
  entry_t ent[TRK_ENTRIES];
  int chain[LINES][$];
  io_seq_t model_link_next[NUM_IO_AGENTS];
  io_seq_t model_commit_next[NUM_IO_AGENTS];
  io_seq_t model_done_next[NUM_IO_AGENTS];
  int outstanding[NUM_IO_AGENTS];
  io_seq_t issue_seq[NUM_IO_AGENTS];
  write_t in_fabric[$];
  int completed_io = 0;
  int last_progress = 0;
  int err_logs = 0;
  line_addr_t err_line;
  agent_id_t err_agent;
  string completion_log[$];

  function automatic line_addr_t line_of(int line);
    return line_addr_t'(64'h1234_0000 + line * 16);
  endfunction

  function automatic void model_reset();
    foreach (ent[i]) begin
      ent[i].valid = 0;
    end
    for (int l = 0; l < LINES; l++) begin
      chain[l].delete();
    end
    for (int a = 0; a < NUM_IO_AGENTS; a++) begin
      model_link_next[a] = '0;
      model_commit_next[a] = '0;
      model_done_next[a] = '0;
      outstanding[a] = 0;
      issue_seq[a] = '0;
    end
    in_fabric.delete();
    completion_log.delete();
  endfunction

  // An entry as it arrives this cycle, before any link or commit
  function automatic entry_t new_entry(bit io, int agent, io_seq_t seq, int line);
    entry_t entry;
    entry = '{
        valid: 1,
        io: io,
        agent: agent,
        seq: seq,
        line: line,
        ordered: 0,
        linked: 0,
        committed: 0,
        commit_cycle: 0,
        ready_cycle: 0,
        arrive_cycle: cycle
    };
    return entry;
  endfunction

  function automatic void model_link(int id);
    ent[id].linked = 1;
    if (chain[ent[id].line].size() == 0) begin
      ent[id].ready_cycle = cycle + $urandom_range(0, 8);
    end
    chain[ent[id].line].push_back(id);
    if (ent[id].io && ent[id].ordered) begin
      check(ent[id].seq == model_link_next[ent[id].agent],
            $sformatf("agent %0d links seq %0d in order (next %0d)", ent[id].agent, ent[id].seq,
                      model_link_next[ent[id].agent]));
      model_link_next[ent[id].agent]++;
    end
  endfunction

  // The write of an agent that may link next: arrived, unlinked, next in sequence
  function automatic int link_candidate(int agent);
    foreach (ent[i]) begin
      if (ent[i].valid && ent[i].io && ent[i].ordered && !ent[i].linked &&
          (ent[i].agent == agent) && (ent[i].seq == model_link_next[agent]) &&
          (ent[i].arrive_cycle < cycle)) begin
        return i;
      end
    end
    return -1;
  endfunction

  // The write of each agent that may look up: linked, next to commit
  function automatic trk_vec_t expected_lookup();
    trk_vec_t lookup;
    lookup = '0;
    foreach (ent[i]) begin
      if (ent[i].valid && ent[i].io && ent[i].ordered && ent[i].linked && !ent[i].committed &&
          (ent[i].seq == model_commit_next[ent[i].agent])) begin
        lookup[i] = 1'b1;
      end
    end
    return lookup;
  endfunction

  function automatic trk_vec_t expected_turn();
    trk_vec_t turn;
    turn = '0;
    foreach (ent[i]) begin
      if (ent[i].valid && ent[i].io && ent[i].ordered && ent[i].linked &&
          (ent[i].seq == model_done_next[ent[i].agent])) begin
        turn[i] = 1'b1;
      end
    end
    return turn;
  endfunction

  // Monitor: every event of the cycle against the model
  always @(posedge clk) begin
    if (rst_n) begin
      trk_vec_t turn;
      trk_vec_t lookup;
      int cand[NUM_IO_AGENTS];
      turn = expected_turn();
      check(io_trk_turn == turn, $sformatf("turn %h expected %h", io_trk_turn, turn));
      lookup = expected_lookup();
      check(io_trk_lookup == lookup, $sformatf("lookup %h expected %h", io_trk_lookup, lookup));
      for (int a = 0; a < NUM_IO_AGENTS; a++) begin
        cand[a] = link_candidate(a);
      end
      check(io_trk_link_valid == ((cand[0] >= 0) || (cand[1] >= 0)), "deferred link offered");
      if (io_trk_link_valid) begin
        check((int'(io_trk_link_id) == cand[0]) || (int'(io_trk_link_id) == cand[1]),
              $sformatf("deferred link of entry %0d", io_trk_link_id));
      end

      if (trk_io_arrive_valid) begin
        int id;
        int agent;
        io_seq_t distance;
        bit in_order;
        id = trk_io_arrive.trk_id;
        agent = trk_io_arrive.io_agent;
        distance = trk_io_arrive.seq - model_done_next[agent];
        in_order = (distance < 8);
        foreach (ent[i]) begin
          if (ent[i].valid && ent[i].io && ent[i].ordered && ent[i].agent == agent &&
              ent[i].seq[2:0] == trk_io_arrive.seq[2:0]) begin
            in_order = 0;
          end
        end
        check(io_trk_ordered == in_order, $sformatf("agent %0d seq %0d ordered %0d", agent,
                                                    trk_io_arrive.seq, io_trk_ordered));
        check(io_trk_link_now == (!in_order || (trk_io_arrive.seq == model_link_next[agent])),
              $sformatf("agent %0d seq %0d links at arrival: %0d", agent, trk_io_arrive.seq,
                        io_trk_link_now));
        check(io_trk_lookup_now == (!in_order || (trk_io_arrive.seq == model_commit_next[agent])),
              $sformatf("agent %0d seq %0d looks up at arrival: %0d", agent, trk_io_arrive.seq,
                        io_trk_lookup_now));
        ent[id].ordered = io_trk_ordered;
        if (io_trk_link_now) begin
          model_link(id);
        end
      end

      if (io_trk_link_valid && trk_io_link_ready) begin
        model_link(io_trk_link_id);
      end

      if (dir_io_commit_valid) begin
        int id;
        id = dir_io_commit_id;
        ent[id].committed = 1;
        ent[id].commit_cycle = cycle;
        if (ent[id].io && ent[id].ordered) begin
          check(ent[id].seq == model_commit_next[ent[id].agent],
                $sformatf("agent %0d commits seq %0d in order", ent[id].agent, ent[id].seq));
          model_commit_next[ent[id].agent]++;
        end
      end

      if (trk_io_done_valid) begin
        int id;
        int line;
        id = trk_io_done_id;
        check(ent[id].committed && ent[id].commit_cycle < cycle, "done after the commit");
        line = ent[id].line;
        check(chain[line].size() > 0 && chain[line][0] == id, "completion at the chain head");
        void'(chain[line].pop_front());
        if (chain[line].size() > 0) begin
          ent[chain[line][0]].ready_cycle = cycle + $urandom_range(0, 8);
        end
        if (ent[id].io) begin
          completion_log.push_back($sformatf("%0d.%0d", ent[id].agent, ent[id].seq));
          outstanding[ent[id].agent]--;
          completed_io++;
          last_progress = cycle;
          if (ent[id].ordered) begin
            check(ent[id].seq == model_done_next[ent[id].agent],
                  $sformatf("agent %0d completes seq %0d in order", ent[id].agent, ent[id].seq));
            model_done_next[ent[id].agent]++;
          end
        end
        ent[id].valid = 0;
      end

      if (io_ras_err.hit != '0) begin
        check(io_ras_err.hit == (NUM_ERR_CLS'(1) << ERR_PROTO), "only protocol errors logged");
        err_logs++;
        err_line = io_ras_err.line_addr;
        err_agent = io_ras_err.agent;
      end
    end
  end

  // Driver
  int coherent_percent = 20;
  int arrive_percent = 50;
  int link_percent = 70;
  int done_percent = 70;
  int commit_percent = 70;
  int hold_commit_id = -1;
  bit issue_on = 1;
  bit allow_gap_hold = 0;
  io_seq_t held_seq;
  int held_agent;

  function automatic int free_entry();
    int free_ids[$];
    foreach (ent[i]) begin
      if (!ent[i].valid) begin
        free_ids.push_back(i);
      end
    end
    if (free_ids.size() == 0) begin
      return -1;
    end
    return free_ids[$urandom_range(free_ids.size() - 1)];
  endfunction

  function automatic bit may_commit(int id);
    return (ent[id].ready_cycle <= cycle) && !ent[id].committed && (id != hold_commit_id) &&
        (!ent[id].io || !ent[id].ordered || io_trk_lookup[id]);
  endfunction

  function automatic bit may_complete(int id);
    return (ent[id].ready_cycle <= cycle) && ent[id].committed && (ent[id].commit_cycle < cycle) &&
        (!ent[id].io || !ent[id].ordered || io_trk_turn[id]);
  endfunction

  // A random chain head that may commit, or complete, this cycle, or -1 when there is none
  function automatic int random_head(bit complete);
    int heads[$];
    for (int l = 0; l < LINES; l++) begin
      if (chain[l].size() > 0) begin
        int id;
        id = chain[l][0];
        if (complete ? may_complete(id) : may_commit(id)) begin
          heads.push_back(id);
        end
      end
    end
    if (heads.size() == 0) begin
      return -1;
    end
    return heads[$urandom_range(heads.size() - 1)];
  endfunction

  // Next falling edge, with the tracker and directory strobes low
  task automatic idle();
    @(negedge clk);
    trk_io_arrive_valid = 1'b0;
    trk_io_link_ready = 1'b0;
    trk_io_done_valid = 1'b0;
    dir_io_commit_valid = 1'b0;
  endtask

  task automatic drive_cycle();
    int coherent_live;
    idle();

    // Agents issue while under their limit of eight
    for (int a = 0; a < NUM_IO_AGENTS; a++) begin
      if (issue_on && (outstanding[a] < 8) && ($urandom_range(99) < 40)) begin
        in_fabric.push_back('{agent: a, seq: issue_seq[a], line: $urandom_range(LINES - 1)});
        issue_seq[a]++;
        outstanding[a]++;
      end
    end

    // One use of the search port: a deferred link, which goes ahead of new requests when the
    // tracker takes it, an I/O arrival or a coherent request
    coherent_live = 0;
    foreach (ent[i]) begin
      coherent_live += (ent[i].valid && !ent[i].io);
    end
    trk_io_link_ready = ($urandom_range(99) < link_percent);
    if (io_trk_link_valid && trk_io_link_ready) begin
      // search port taken by the link
    end else if ((in_fabric.size() > 0) && ($urandom_range(99) < arrive_percent)) begin
      int pick;
      int id;
      pick = $urandom_range(in_fabric.size() - 1);
      if (allow_gap_hold && (in_fabric[pick].agent == held_agent) &&
          (in_fabric[pick].seq == held_seq)) begin
        pick = -1;
      end
      id = free_entry();
      if (pick >= 0 && id >= 0) begin
        ent[id] = new_entry(1, in_fabric[pick].agent, in_fabric[pick].seq, in_fabric[pick].line);
        trk_io_arrive_valid = 1'b1;
        trk_io_arrive = '{
            trk_id: trk_id_t'(id),
            io_agent: io_agent_t'(in_fabric[pick].agent),
            seq: in_fabric[pick].seq,
            partial: 1'($urandom)
        };
        trk_io_arrive_line = line_of(in_fabric[pick].line);
        in_fabric.delete(pick);
      end
    end
    if (!trk_io_arrive_valid && !(io_trk_link_valid && trk_io_link_ready) && (coherent_live < 12)
        && ($urandom_range(99) < coherent_percent)) begin
      int id;
      id = free_entry();
      if (id >= 0) begin
        ent[id] = new_entry(0, 0, '0, $urandom_range(LINES - 1));
        model_link(id);
      end
    end
    if (trk_io_arrive_valid) begin
      trk_io_link_ready = 1'b0;
    end

    // One commit: a chain head that may look up. An ordered write waits for its agent's
    // preceding write to commit.
    if ($urandom_range(99) < commit_percent) begin
      int id;
      id = random_head(0);
      if (id >= 0) begin
        dir_io_commit_valid = 1'b1;
        dir_io_commit_id = trk_id_t'(id);
      end
    end

    // One completion: a committed chain head whose work is done and, for an ordered write, whose
    // turn it is
    if ($urandom_range(99) < done_percent) begin
      int id;
      id = random_head(1);
      if (id >= 0) begin
        trk_io_done_valid = 1'b1;
        trk_io_done_id = trk_id_t'(id);
      end
    end
  endtask

  task automatic drain(input string name);
    int start;
    start = cycle;
    issue_on = 0;
    while ((outstanding[0] + outstanding[1] > 0) && (cycle - last_progress < LIVE_BOUND)) begin
      drive_cycle();
    end
    check(outstanding[0] + outstanding[1] == 0,
          $sformatf("%s: every write completes (%0d left)", name, outstanding[0] + outstanding[1]));
    issue_on = 1;
  endtask

  task automatic run_random(input int cycles, input string name);
    last_progress = cycle;
    repeat (cycles) begin
      drive_cycle();
      check(cycle - last_progress < LIVE_BOUND || outstanding[0] + outstanding[1] == 0,
            $sformatf("%s: writes keep completing", name));
      if (cycle - last_progress >= LIVE_BOUND) begin
        break;
      end
    end
    drain(name);
    idle();
  endtask

  task automatic do_reset();
    idle();
    rst_n = 1'b0;
    model_reset();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Directed arrival of one write, after any deferred link the tracker would take first
  task automatic arrive(input int agent, input io_seq_t seq, input int line, output int id,
                        input bit partial = 0);
    @(negedge clk);
    trk_io_done_valid = 1'b0;
    dir_io_commit_valid = 1'b0;
    trk_io_link_ready = 1'b1;
    while (io_trk_link_valid) begin
      @(negedge clk);
    end
    trk_io_link_ready = 1'b0;
    id = free_entry();
    ent[id] = new_entry(1, agent, seq, line);
    outstanding[agent]++;
    trk_io_arrive_valid = 1'b1;
    trk_io_arrive = '{trk_id: trk_id_t'(id), io_agent: io_agent_t'(agent), seq: seq, partial: partial};
    trk_io_arrive_line = line_of(line);
    @(negedge clk);
    trk_io_arrive_valid = 1'b0;
  endtask

  // Two agents write lines A and B in opposite orders, second writes first
  task automatic two_agents_two_lines();
    string expect_order[$] = '{"0.0", "0.1", "1.0", "1.1"};
    int id;
    issue_on = 0;
    completion_log.delete();
    arrive(0, 8'd1, 1, id);
    arrive(1, 8'd1, 0, id);
    arrive(0, 8'd0, 0, id);
    arrive(1, 8'd0, 1, id);
    drain("two agents, two lines");
    idle();
    check(completion_log.size() == 4, $sformatf("four writes complete (%p)", completion_log));
    foreach (expect_order[i]) begin
      check(completion_log.size() > i && completion_log[i] == expect_order[i],
            $sformatf("completion %0d is %s", i, expect_order[i]));
    end
    for (int a = 0; a < NUM_IO_AGENTS; a++) begin
      issue_seq[a] = 8'd2;
    end
  endtask

  // Eight writes of one agent in reverse order: nothing links until the first arrives
  task automatic reverse_eight(input int agent);
    io_seq_t base;
    int id;
    base = issue_seq[agent];
    issue_on = 0;
    for (int k = 7; k >= 1; k--) begin
      arrive(agent, base + io_seq_t'(k), k % LINES, id);
      check(!io_trk_link_valid, "no deferred link while the first write is missing");
    end
    repeat (10) begin
      @(negedge clk);
      trk_io_link_ready = 1'b1;
      check(!io_trk_link_valid, "gap holds every later write");
    end
    trk_io_link_ready = 1'b0;
    arrive(agent, base, 0, id);
    issue_seq[agent] = base + 8'd8;
    drain("eight in reverse order");
    idle();
  endtask

  // An agent's later write heads an idle line while its earlier write waits behind an
  // uncommitted request. The later write must not look up, and so cannot hold a way busy, until
  // the earlier one has committed.
  task automatic later_write_waits(input int agent);
    io_seq_t base;
    int blocker;
    int first;
    int second;
    base = issue_seq[agent];
    issue_on = 0;
    @(negedge clk);
    blocker = free_entry();
    ent[blocker] = new_entry(0, 0, '0, 0);
    model_link(blocker);
    hold_commit_id = blocker;
    arrive(agent, base, 0, first);
    arrive(agent, base + 8'd1, 1, second);
    repeat (40) begin
      drive_cycle();
      #1;
      check(!io_trk_lookup[second] && !ent[second].committed,
            "the later write waits for its predecessor's commit");
    end
    check(ent[first].linked && ent[second].linked && !ent[first].committed,
          "both writes linked, the first held behind the uncommitted request");
    hold_commit_id = -1;
    issue_seq[agent] = base + 8'd2;
    drain("later write waits for the commit");
    idle();
    check(ent[first].commit_cycle < ent[second].commit_cycle, "the two writes commit in order");
  endtask

  // A ninth write breaks the limit and is logged and served without order
  task automatic ninth_write(input int agent);
    io_seq_t base;
    int logs;
    int id;
    int ninth;
    base = issue_seq[agent];
    logs = err_logs;
    issue_on = 0;
    for (int k = 1; k < 8; k++) begin
      arrive(agent, base + io_seq_t'(k), 1, id);
    end
    check(err_logs == logs, "eight writes in flight are within the limit");
    arrive(agent, base + 8'd8, 2, ninth);
    @(negedge clk);
    check(err_logs == logs + 1, "the ninth write is logged");
    check(err_line == line_of(2) && err_agent == agent_id_t'(IO_AGENT_BASE + agent),
          "log names the line and the agent");
    check(ent[ninth].linked && !ent[ninth].ordered, "the ninth write links at once without order");
    arrive(agent, base, 0, id);
    drain("ninth write");
    idle();
    // The ninth write took no place in the order, so the count goes on from its number
    issue_seq[agent] = base + 8'd8;
  endtask

  // Byte enables of partial writes: pulled beats give the strobes, dirty snoop data or a full
  // write gives a whole line, and an entry that is not an I/O write gets a whole line
  task automatic beat_in(input int id, input logic beat, input dat_opcode_e opcode,
                         input beat_be_t be, input bit stall);
    @(negedge clk);
    ing_buf_wr_valid = 1'b1;
    ing_buf_wr = '{slot: trk_id_t'(id), beat: beat, be: be, poison: 1'b0, data: {8{$urandom}}};
    ing_buf_wr_opcode = opcode;
    buf_ing_wr_ready = !stall;
    if (stall) begin
      @(negedge clk);
      buf_ing_wr_ready = 1'b1;
    end
    @(negedge clk);
    ing_buf_wr_valid = 1'b0;
  endtask

  // One memory write offered until taken. A partial write over memory is held for the cycle
  // in which its strobes are read, and any other write is taken at once.
  task automatic mem_write(input int id, input line_be_t be, input bit held, input string what);
    @(negedge clk);
    trk_io_wr_valid = 1'b1;
    trk_io_wr_id = trk_id_t'(id);
    #1;
    check(io_mem_wr_hold == held, $sformatf("%s: held %0d in its first cycle", what, io_mem_wr_hold));
    if (held) begin
      @(negedge clk);
      #1;
      check(!io_mem_wr_hold, $sformatf("%s: still held in its second cycle", what));
    end
    check(io_mem_wr_be == be, $sformatf("%s: strobes %h, expected %h", what, io_mem_wr_be, be));
    trk_io_wr_taken = 1'b1;
    @(negedge clk);
    trk_io_wr_valid = 1'b0;
    trk_io_wr_taken = 1'b0;
  endtask

  // A partial write beyond the limit of eight keeps its own strobes, and its slot written whole
  // afterwards by another entry gets a whole line again
  task automatic ninth_partial(input int agent);
    io_seq_t base;
    int logs;
    int id;
    int ninth;
    beat_be_t be0;
    beat_be_t be1;
    base = issue_seq[agent];
    logs = err_logs;
    issue_on = 0;
    be0 = beat_be_t'($urandom);
    be1 = beat_be_t'($urandom);
    for (int k = 1; k < 8; k++) begin
      arrive(agent, base + io_seq_t'(k), 1, id, 1);
    end
    arrive(agent, base + 8'd8, 2, ninth, 1);
    @(negedge clk);
    check(err_logs == logs + 1 && !ent[ninth].ordered, "the ninth partial write is out of order");
    beat_in(ninth, 1'b0, DAT_WR_DATA, be0, 0);
    beat_in(ninth, 1'b1, DAT_WR_DATA, be1, 1);
    mem_write(ninth, {be1, be0}, 1, "ninth partial write");
    mem_write(ninth, '1, 0, "a later write of the ninth's slot");
    arrive(agent, base, 0, id);
    drain("ninth partial write");
    idle();
    issue_seq[agent] = base + 8'd8;
  endtask

  task automatic strobes(input int agent);
    int id_partial;
    int id_dirty;
    int id_full;
    int id_other;
    beat_be_t be0;
    beat_be_t be1;
    io_seq_t base;
    base = issue_seq[agent];
    issue_on = 0;
    be0 = beat_be_t'($urandom);
    be1 = beat_be_t'($urandom);
    arrive(agent, base, 0, id_partial, 1);
    arrive(agent, base + 8'd1, 1, id_dirty, 1);
    arrive(agent, base + 8'd2, 2, id_full, 0);
    id_other = free_entry();
    beat_in(id_partial, 1'b1, DAT_WR_DATA, be1, 1);
    beat_in(id_partial, 1'b0, DAT_WR_DATA, be0, 0);
    beat_in(id_dirty, 1'b0, DAT_SNP_RESP_DATA, '1, 0);
    beat_in(id_dirty, 1'b0, DAT_WR_DATA, be0, 0);
    beat_in(id_dirty, 1'b1, DAT_WR_DATA, be1, 0);
    beat_in(id_full, 1'b0, DAT_WR_DATA, be0, 0);
    beat_in(id_full, 1'b1, DAT_WR_DATA, be1, 0);
    beat_in(id_other, 1'b0, DAT_WR_DATA, be0, 0);
    mem_write(id_partial, {be1, be0}, 1, "partial write strobes");
    mem_write(id_dirty, '1, 0, "partial write over a dirty line writes the whole line");
    mem_write(id_full, '1, 0, "full write writes the whole line");
    mem_write(id_other, '1, 0, "other entries write whole lines");
    issue_seq[agent] = base + 8'd3;
    drain("strobes");
    idle();
  endtask

  // Byte-enable store errors, expected from the interface specification: a partial write whose
  // enables fail their parity check goes out with the enables as read, poisons both beats of its
  // slot and logs ERR_BUF_PAR with {slot, first bad beat} and agent 31
  task automatic be_error(input int agent, input int mode, input string what);
    int id;
    int poisons;
    int errs;
    beat_be_t be0;
    beat_be_t be1;
    line_be_t stored;
    io_seq_t base;
    base = issue_seq[agent];
    issue_on = 0;
    be0 = beat_be_t'($urandom);
    be1 = beat_be_t'($urandom);
    arrive(agent, base, 0, id, 1);
    if (mode == 0) begin
      @(negedge clk);
      inject_be = 1'b1;
      @(negedge clk);
      inject_be = 1'b0;
    end
    beat_in(id, 1'b0, DAT_WR_DATA, be0, 0);
    beat_in(id, 1'b1, DAT_WR_DATA, be1, 0);
    stored = {be1, be0};
    // A beat's enables reach the register file a cycle after the beat
    @(negedge clk);
    if (mode == 0) begin
      stored[0] = !stored[0];
    end else if (mode == 1) begin
      u_dut.u_be_rf.mem_q[id][5] = !u_dut.u_be_rf.mem_q[id][5];
      u_dut.u_be_rf.mem_q[id][BE_W+9] = !u_dut.u_be_rf.mem_q[id][BE_W+9];
      stored[5] = !stored[5];
      stored[BE_W+9] = !stored[BE_W+9];
    end else if (mode == 2) begin
      u_dut.u_be_rf.mem_q[id][BE_W+2] = !u_dut.u_be_rf.mem_q[id][BE_W+2];
      stored[BE_W+2] = !stored[BE_W+2];
    end
    poisons = be_poison_count;
    errs = be_err_count;
    mem_write(id, stored, 1, what);
    @(negedge clk);
    if (mode == 3) begin
      check(be_poison_count == poisons && be_err_count == errs,
            $sformatf("%s: clean enables neither poison nor log", what));
    end else begin
      check(be_poison_count > poisons && be_poison_slot == trk_id_t'(id),
            $sformatf("%s: slot %0d poisoned", what, id));
      check(be_err_count == errs + 1 && be_err_last.hit == (8'(1) << ERR_BUF_PAR)
            && be_err_last.line_addr == LINE_ADDR_W'({trk_id_t'(id), mode == 2})
            && be_err_last.agent == HOME_ID,
            $sformatf("%s: one ERR_BUF_PAR log naming slot %0d, got %0d logs, line %h", what, id,
                      be_err_count - errs, be_err_last.line_addr));
    end
    issue_seq[agent] = base + 8'd1;
    drain(what);
    idle();
  endtask

  initial begin
    rst_n = 1'b0;
    inject_be = 1'b0;
    ing_buf_wr_valid = 1'b0;
    ing_buf_wr = '0;
    ing_buf_wr_opcode = DAT_WR_DATA;
    buf_ing_wr_ready = 1'b1;
    trk_io_wr_valid = 1'b0;
    trk_io_wr_id = '0;
    trk_io_wr_taken = 1'b0;
    trk_io_arrive_valid = 1'b0;
    trk_io_arrive = '0;
    trk_io_arrive_line = '0;
    trk_io_link_ready = 1'b0;
    trk_io_done_valid = 1'b0;
    trk_io_done_id = '0;
    dir_io_commit_valid = 1'b0;
    dir_io_commit_id = '0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    two_agents_two_lines();
    later_write_waits(0);
    later_write_waits(1);
    reverse_eight(0);
    reverse_eight(1);
    run_random(20000, "random");
    coherent_percent = 60;
    done_percent = 30;
    run_random(20000, "busy chains");
    coherent_percent = 5;
    link_percent = 20;
    arrive_percent = 90;
    run_random(20000, "slow links");

    // Reset in mid-traffic, then numbering from zero again
    coherent_percent = 20;
    link_percent = 70;
    arrive_percent = 50;
    done_percent = 70;
    repeat (300) drive_cycle();
    do_reset();
    two_agents_two_lines();
    run_random(10000, "after reset");

    strobes(0);
    strobes(1);
    ninth_write(1);
    run_random(5000, "after the ninth write");
    ninth_partial(0);
    run_random(5000, "after the ninth partial write");

    check(be_poison_count == 0 && be_err_count == 0, "no byte-enable error without one planted");
    be_error(0, 0, "injected byte-enable error");
    be_error(1, 1, "one flipped enable in each beat");
    be_error(0, 2, "one flipped enable in beat 1");
    be_error(1, 3, "clean partial write after the errors");
    run_random(5000, "after the byte-enable errors");

    $display("io_order: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "io_order failed");
    end
    $finish;
  end

endmodule
