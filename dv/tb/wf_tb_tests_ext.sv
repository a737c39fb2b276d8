// Top-level tests of atomics, I/O coherence, uncorrectable directory errors and RAS
`include "wf_tb_dispatch.svh"

module wf_tb_tests_ext
  import wf_pkg::*;
  import wf_tb_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  wf_tb_ras_tests u_ras (
      .clk  (clk),
      .rst_n(rst_n)
  );

  localparam int HOME = int'(HOME_ID);
  localparam int IO0 = IO_AGENT_BASE;
  localparam int IO1 = IO_AGENT_BASE + 1;

  `include "wf_tb_helpers.svh"

  // Port observations the tests judge by
  int invwb_count[line_addr_t];
  agent_vec_t invwb_targets[line_addr_t];
  int aw_lines[line_addr_t];
  int granted_other_slice;
  int dat_out_poison[line_addr_t];

  initial granted_other_slice = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (tb_top.home_fab_snp_valid && tb_top.home_fab_snp.opcode == SNP_INV_WB &&
          int'(tb_top.home_fab_snp.tgt) < NUM_CACHE_AGENTS) begin
        if (!invwb_count.exists(tb_top.home_fab_snp.line_addr)) begin
          invwb_count[tb_top.home_fab_snp.line_addr]   = 0;
          invwb_targets[tb_top.home_fab_snp.line_addr] = '0;
        end
        invwb_count[tb_top.home_fab_snp.line_addr]++;
        invwb_targets[tb_top.home_fab_snp.line_addr][tb_top.home_fab_snp.tgt[3:0]] = 1'b1;
      end
      if (tb_top.home_axi_awvalid && tb_top.axi_home_awready) begin
        if (!aw_lines.exists(tb_top.home_axi_awaddr[ADDR_W-1:LINE_OFS_W]))
          aw_lines[tb_top.home_axi_awaddr[ADDR_W-1:LINE_OFS_W]] = 0;
        aw_lines[tb_top.home_axi_awaddr[ADDR_W-1:LINE_OFS_W]]++;
      end
      if (tb_top.fab_home_req_valid && tb_top.fab_home_req.granted &&
          slice_of(tb_top.fab_home_req.addr[ADDR_W-1:LINE_OFS_W]) != slice_id_t'(knob_slice))
        granted_other_slice++;
    end
  end

  // Atomic results, written from the operation table without the testbench's other models
  function automatic logic [63:0] spec_atomic(atomic_op_e op, logic [63:0] old, logic [63:0] x,
                                              logic [63:0] c);
    logic [64:0] sum;
    logic [63:0] bias;
    bias = 64'h8000_0000_0000_0000;
    case (op)
      ATM_ADD: begin
        sum = {1'b0, old} + {1'b0, x};
        return sum[63:0];
      end
      ATM_SWAP: return x;
      ATM_CAS:  return ((old ^ c) == '0) ? x : old;
      // signed order is the unsigned order with the sign bit flipped
      ATM_SMIN: return ((old ^ bias) <= (x ^ bias)) ? old : x;
      ATM_SMAX: return ((old ^ bias) >= (x ^ bias)) ? old : x;
      ATM_UMIN: return (old <= x) ? old : x;
      ATM_UMAX: return (old >= x) ? old : x;
      default:  return old;
    endcase
  endfunction

  // Helpers of these tests
  function automatic void push_full(int agent, req_opcode_e opcode, line_addr_t line_addr,
                                    atomic_op_e op, logic [63:0] value, line_data_t data,
                                    line_be_t be, bit fixed, int word, logic [63:0] compare);
    tb_cmd_t c;
    c.kind = CMD_REQ;
    c.cycle = tb_cycle;
    c.opcode = opcode;
    c.line_addr = line_addr;
    c.atomic_op = op;
    c.value = value;
    c.io_data = data;
    c.io_be = be;
    c.fixed = fixed;
    c.word = word;
    c.compare = compare;
    agent_cmd_q[agent].push_back(c);
  endfunction

  function automatic void push_io(int agent, req_opcode_e opcode, line_addr_t line_addr,
                                  line_data_t data = '0, line_be_t be = '0, bit [1:0] poison = '0);
    push_full(agent, opcode, line_addr, ATM_ADD, 64'(poison), data, be, 1'b0, 0, '0);
  endfunction

  function automatic void push_atomic(int agent, line_addr_t line_addr, atomic_op_e op, int word,
                                      logic [63:0] operand, logic [63:0] compare);
    push_full(agent, REQ_ATOMIC, line_addr, op, operand, '0, '0, 1'b1, word, compare);
  endfunction

  // The record of agent's request for a line issued at or after index first, once done
  task automatic wait_rec(int agent, line_addr_t line_addr, int first, output int idx);
    idx = -1;
    while (idx < 0) begin
      @(posedge clk);
      for (int i = first; i < req_log.size(); i++)
      if (req_log[i].agent == agent && req_log[i].line_addr == line_addr && req_log[i].done) begin
        idx = i;
        break;
      end
    end
  endtask

  task automatic io_req(int agent, req_opcode_e opcode, line_addr_t line_addr, line_data_t data,
                        line_be_t be, bit [1:0] poison, output int idx);
    int first;
    first = req_log.size();
    push_io(agent, opcode, line_addr, data, be, poison);
    wait_rec(agent, line_addr, first, idx);
  endtask

  task automatic do_atomic(int agent, line_addr_t line_addr, atomic_op_e op, int word,
                           logic [63:0] operand, logic [63:0] compare, output int idx);
    int first;
    first = req_log.size();
    push_atomic(agent, line_addr, op, word, operand, compare);
    wait_rec(agent, line_addr, first, idx);
  endtask

  // Store a value to one word of a line the agent owns: the store lands on a random word, so
  // the word is found afterwards
  task automatic store_word(int agent, line_addr_t line_addr, logic [63:0] value, output int word);
    line_data_t data;
    push_cmd(agent, CMD_STORE, line_addr, tb_cycle, value);
    while (agent_cmd_q[agent].size() != 0) @(posedge clk);
    data = agent_data[agent][line_addr];
    word = -1;
    for (int w = 0; w < 8; w++) if (data[w*64+:64] == value && word < 0) word = w;
    tb_check(word >= 0, $sformatf("store: value %h not found in line %h", value, line_addr));
    if (word < 0) word = 0;
  endtask

  function automatic logic [63:0] word_of(line_data_t data, int word);
    return data[word*64+:64];
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int i = 0; i < 16; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic line_data_t merge_line(line_data_t base, line_data_t over, line_be_t be);
    line_data_t value;
    value = base;
    for (int b = 0; b < LINE_BYTES; b++) if (be[b]) value[b*8+:8] = over[b*8+:8];
    return value;
  endfunction

  // A broadcast of holders unknown: one INV_WB to every caching agent for the line
  function automatic void expect_broadcast(line_addr_t line_addr, int count_before, string what);
    int n;
    n = invwb_count.exists(line_addr) ? invwb_count[line_addr] : 0;
    tb_check(n - count_before == NUM_CACHE_AGENTS && invwb_targets.exists(line_addr) &&
                 invwb_targets[line_addr] == '1, $sformatf(
             "%s: %0d INV_WB for line %h to agents %h, expected one to each of the 16",
             what,
             n - count_before,
             line_addr,
             invwb_targets.exists(line_addr) ? invwb_targets[line_addr] : '0
             ));
    invwb_targets[line_addr] = '0;
  endfunction

  function automatic int invwb_of(line_addr_t line_addr);
    return invwb_count.exists(line_addr) ? invwb_count[line_addr] : 0;
  endfunction

  // Atomics

  // Each operation on a line Modified in another cache, with sign and carry edges, and once each
  // on a line held E clean, held S by two agents, and held by nobody
  task automatic t_atomic_modified(atomic_op_e op, output string reason);
    logic [63:0] olds[$];
    logic [63:0] operands[$];
    logic [63:0] compares[$];
    int idx;
    int word;
    int owner;
    int requester;
    line_addr_t l;
    logic [63:0] old;
    logic [63:0] expected;
    line_data_t line_before;
    reason = "";
    case (op)
      ATM_ADD: begin
        olds     = '{64'hFFFF_FFFF_FFFF_FFFF, 64'h7FFF_FFFF_FFFF_FFFF, 64'h0000_0000_FFFF_FFFF,
                     64'h8000_0000_0000_0000, 64'h0123_4567_89AB_CDEF};
        operands = '{64'h1, 64'h1, 64'h1, 64'h8000_0000_0000_0000, 64'hFEDC_BA98_7654_3211};
      end
      ATM_SWAP: begin
        olds     = '{64'h0123_4567_89AB_CDEF, 64'hFFFF_FFFF_FFFF_FFFF, 64'h8000_0000_0000_0001};
        operands = '{64'hFFFF_FFFF_FFFF_FFFF, 64'h0000_0000_0000_0001, 64'h7FFF_FFFF_FFFF_FFFE};
      end
      ATM_CAS: begin
        // succeeds, fails on the sign bit, fails on bit 0, succeeds writing the old value back
        olds     = '{64'h0123_4567_89AB_CDEF, 64'h0123_4567_89AB_CDEF, 64'hFFFF_FFFF_FFFF_FFFF,
                     64'h8000_0000_0000_0000};
        operands = '{64'h5555_AAAA_5555_AAAA, 64'h5555_AAAA_5555_AAAA, 64'h1, 64'h8000_0000_0000_0000};
        compares = '{64'h0123_4567_89AB_CDEF, 64'h8123_4567_89AB_CDEF, 64'hFFFF_FFFF_FFFF_FFFE,
                     64'h8000_0000_0000_0000};
      end
      default: begin
        // the signed and unsigned orders disagree on the first four pairs; a store of zero is
        // replaced by a random value in the agent, so no stored word is zero
        olds = '{64'h8000_0000_0000_0000, 64'h7FFF_FFFF_FFFF_FFFF, 64'hFFFF_FFFF_FFFF_FFFF,
                 64'h0000_0000_0000_0001, 64'h0000_0000_0000_0005, 64'hFFFF_FFFF_FFFF_FFFE};
        operands = '{64'h7FFF_FFFF_FFFF_FFFF, 64'h8000_0000_0000_0000, 64'h0000_0000_0000_0001,
                     64'hFFFF_FFFF_FFFF_FFFF, 64'h0000_0000_0000_0005, 64'hFFFF_FFFF_FFFF_FFFF};
      end
    endcase
    while (compares.size() < olds.size()) compares.push_back(64'h0);

    // Modified in another cache
    foreach (olds[i]) begin
      l = make_line(600 + int'(op) * 16 + i, 7);
      owner = 1 + (i * 3) % 15;
      requester = (owner + 5) % 16;
      do_req(owner, REQ_READ_UNIQUE, l, idx);
      store_word(owner, l, olds[i], word);
      do_atomic(requester, l, op, word, operands[i], compares[i], idx);
      expected = spec_atomic(op, olds[i], operands[i], compares[i]);
      tb_check(req_log[idx].have_old && req_log[idx].expected_old == olds[i] && !req_log[idx].poison,
               $sformatf(
               "%s on a modified line: agent %0d was answered for old word %h poison %0d, stored %h",
               op.name(),
               requester,
               req_log[idx].expected_old,
               req_log[idx].poison,
               olds[i]
               ));
      tb_check(word_of(golden_read(l), word) == expected, $sformatf(
               "%s on a modified line: word %h after the operation, the table gives %h",
               op.name(),
               word_of(
                   golden_read(l), word
               ),
               expected
               ));
      expect_state(owner, l, GS_I, "owner after an atomic");
      expect_state(requester, l, GS_I, "requester after an atomic");
    end

    // Clean owner, two sharers, no holder
    for (int k = 0; k < 3; k++) begin
      l = make_line(600 + int'(op) * 16 + 10 + k, 7);
      if (k == 0) do_req(4, REQ_READ_UNIQUE, l, idx);
      if (k == 1) begin
        do_req(4, REQ_READ_SHARED, l, idx);
        do_req(5, REQ_READ_SHARED, l, idx);
        // a late answer from one sharer must hold the result back
        wait_cycles(10);
        fab_hold_next[4][CH_RSP] += 100;
      end
      word = 2 * k + 1;
      line_before = golden_read(l);
      old = word_of(line_before, word);
      do_atomic(k == 1 ? 5 : 9, l, op, word, operands[k], (op == ATM_CAS && k != 2) ? old :
                    compares[k], idx);
      expected = spec_atomic(op, old, operands[k], (op == ATM_CAS && k != 2) ? old : compares[k]);
      tb_check(req_log[idx].have_old && req_log[idx].expected_old == old, $sformatf(
               "%s on a line in case %0d: answered for old word %h, memory held %h",
               op.name(),
               k,
               req_log[idx].expected_old,
               old
               ));
      tb_check(word_of(golden_read(l), word) == expected, $sformatf(
               "%s in case %0d: word %h after the operation, the table gives %h",
               op.name(),
               k,
               word_of(
                   golden_read(l), word
               ),
               expected
               ));
      expect_state(4, l, GS_I, "holder after an atomic");
      expect_state(5, l, GS_I, "holder after an atomic");
    end

    // memory holds every result
    wait_idle();
    tb_top.wait_axi_quiet();
    foreach (olds[i]) begin
      l = make_line(600 + int'(op) * 16 + i, 7);
      tb_check(mem_read(l) == golden_read(l), $sformatf(
               "%s: memory of line %h is %h, expected %h", op.name(), l, mem_read(l), golden_read(l)
               ));
    end
  endtask

  // Three atomics to one modified line at once: each sees the result of the one served before it
  task automatic t_atomic_chain(output string reason);
    line_addr_t l;
    int idx;
    int word;
    int first;
    int agents[3];
    int recs[3];
    int order[3];
    atomic_op_e ops[3];
    logic [63:0] operands[3];
    logic [63:0] compares[3];
    logic [63:0] value;
    reason = "";
    ops = '{ATM_ADD, ATM_CAS, ATM_SMAX};
    for (int round = 0; round < 4; round++) begin
      l = make_line(640 + round, 7);
      do_req(1, REQ_READ_UNIQUE, l, idx);
      store_word(1, l, 64'hFFFF_FFFF_FFFF_FFF0 + 64'(round), word);
      value = word_of(golden_read(l), word);
      agents = '{2, 3, 4 + round};
      operands = '{64'h10 + 64'(round), 64'h8000_0000_0000_0000, 64'h7000_0000_0000_0000};
      // the compare value matches only if the add was served first
      compares = '{64'h0, value + operands[0], 64'h0};
      first = req_log.size();
      for (int k = 0; k < 3; k++) push_atomic(agents[k], l, ops[k], word, operands[k], compares[k]);
      wait_idle();
      for (int k = 0; k < 3; k++) begin
        recs[k] = -1;
        for (int i = first; i < req_log.size(); i++)
        if (req_log[i].agent == agents[k] && req_log[i].line_addr == l) recs[k] = i;
        tb_check(recs[k] >= 0 && req_log[recs[k]].done, $sformatf(
                 "atomic chain: atomic %0d of round %0d did not complete", k, round));
        if (recs[k] < 0) return;
        order[k] = k;
      end

      // the home's service order is the order it sent the results
      for (int a = 0; a < 3; a++)
      for (int b = a + 1; b < 3; b++)
      if (req_log[recs[order[b]]].service_cycle < req_log[recs[order[a]]].service_cycle) begin
        int swap;
        swap = order[a];
        order[a] = order[b];
        order[b] = swap;
      end
      for (int k = 0; k < 3; k++) begin
        int n;
        n = order[k];
        tb_check(req_log[recs[n]].have_old && req_log[recs[n]].expected_old == value, $sformatf(
                 "atomic chain round %0d: %s served %0d-th saw %h, the chain gives %h",
                 round,
                 ops[n].name(),
                 k,
                 req_log[recs[n]].expected_old,
                 value
                 ));
        value = spec_atomic(ops[n], value, operands[n], compares[n]);
      end
      tb_check(word_of(golden_read(l), word) == value, $sformatf(
               "atomic chain round %0d: word %h after three atomics, the table gives %h",
               round,
               word_of(
                   golden_read(l), word
               ),
               value
               ));
    end
    wait_idle();
    tb_top.wait_axi_quiet();
  endtask

  // Poisoned old line: the requester is told and the poisoned beat is written back poisoned
  task automatic t_atomic_poison(output string reason);
    line_addr_t l;
    int idx;
    int word;
    reason = "";

    // poison from memory on the beat of the word (RUSER)
    l = make_line(660, 7);
    word = 1;
    tb_top.u_mem.poison_store[l] = 2'b01;
    expect_poison[l] = 1;
    do_atomic(2, l, ATM_ADD, word, 64'h1, '0, idx);
    tb_check(req_log[idx].poison, "atomic on a poisoned line: requester not told");
    expect_poison.delete(l);
    wait_idle();
    tb_top.wait_axi_quiet();
    tb_check(aw_lines.exists(l) && tb_top.u_mem.poison_store[l] == 2'b01, $sformatf(
             "atomic on a poisoned line: memory poison %b after %0d writes, expected beat 0 poisoned",
             tb_top.u_mem.poison_store[l],
             aw_lines.exists(l) ? aw_lines[l] : 0
             ));

    // poison on the other beat stays with that beat
    l = make_line(661, 7);
    tb_top.u_mem.poison_store[l] = 2'b10;
    do_atomic(3, l, ATM_SWAP, 2, 64'h1234, '0, idx);
    wait_idle();
    tb_top.wait_axi_quiet();
    tb_check(aw_lines.exists(l) && tb_top.u_mem.poison_store[l] == 2'b10, $sformatf(
             "atomic beside a poisoned beat: memory poison %b, expected beat 1 poisoned only",
             tb_top.u_mem.poison_store[l]
             ));

    // read error on the old line: both beats poisoned, logged once. In MD a read that supplies
    // the directory state takes the broadcast flow instead, so the line is cached first.
    l = make_line(662, 7);
    if (tb_variant_md != 0) begin
      do_req(5, REQ_READ_SHARED, l, idx);
      do_req(6, REQ_READ_SHARED, l, idx);
    end
    tb_top.u_mem.rerr_lines[l] = 1;
    do_atomic(4, l, ATM_UMAX, 7, 64'hFFFF_0000_0000_0000, '0, idx);
    tb_check(req_log[idx].poison, "atomic after a read error: requester not told");
    wait_idle();
    tb_top.wait_axi_quiet();
    tb_check(aw_lines.exists(l) && tb_top.u_mem.poison_store[l] == 2'b11, $sformatf(
             "atomic after a read error: memory poison %b, expected both beats",
             tb_top.u_mem.poison_store.exists(l) ? tb_top.u_mem.poison_store[l] : 2'b00
             ));
    wait_cycles(10);
    expect_log(ERR_AXI_RD, 1, l, HOME, 1, 0, "atomic after a read error");
  endtask

  // Atomics the home must refuse: from an I/O agent, and to another slice
  task automatic t_atomic_malformed(output string reason);
    line_addr_t l;
    line_addr_t other;
    int idx;
    int first;
    reason = "";
    l = make_line(670, 7);
    other = make_line(670, 7, (knob_slice + 5) % 16);

    first = req_log.size();
    push_req(IO0, REQ_ATOMIC, l, tb_cycle, ATM_ADD);
    wait_rec(IO0, l, first, idx);
    tb_check(req_log[idx].data_src == -2, "atomic from an I/O agent: not refused with RSP_ERR");
    do_atomic(6, other, ATM_ADD, 3, 64'h1, '0, idx);
    tb_check(req_log[idx].data_src == -2, "atomic to another slice: not refused with RSP_ERR");
    tb_check(tb_top.u_fabric.rsp_err_count == 2, $sformatf(
             "refused atomics: %0d RSP_ERR for 2 requests", tb_top.u_fabric.rsp_err_count));
    wait_cycles(10);
    // a refused request has no entry, so only the sender of ERR_PROTO is defined
    expect_log(ERR_PROTO, 0, l, IO0, 1, 0, "atomic from an I/O agent");
    expect_log(ERR_SLICE, 1, other, 6, 1, 0, "atomic to another slice");
    expect_reg(REG_IRQ_STATUS, 32'h3, 32'hFF, "refused atomics IRQ_STATUS");

    // the line is served as usual afterwards
    do_atomic(7, l, ATM_ADD, 0, 64'h5, '0, idx);
    tb_check(req_log[idx].data_src == HOME && req_log[idx].have_old, $sformatf(
             "atomic after refused ones: answered by %0d", req_log[idx].data_src));
  endtask

  // I/O

  // Payload then flag from one I/O agent, reordered by the fabric; a core that sees the new flag
  // must see the new payload
  task automatic t_io_payload_flag(output string reason);
    line_addr_t payload;
    line_addr_t flag;
    line_data_t payload_value;
    line_data_t flag_value;
    int idx;
    int polls;
    int core;
    bit seen;
    reason = "";
    payload = make_line(700, 1);
    flag = make_line(701, 1);
    for (int round = 0; round < 12; round++) begin
      payload_value = random_line();
      flag_value = random_line();
      flag_value[63:0] = 64'(round + 1);
      // the payload's request or data is held back, so the flag can overtake it
      if (round % 2 == 0) fab_hold_next[IO0][CH_REQ] += 20 + $urandom_range(40);
      else fab_hold_next[IO0][CH_DAT] += 20 + $urandom_range(40);
      push_io(IO0, REQ_IO_WRITE, payload, payload_value);
      push_io(IO0, REQ_IO_WRITE, flag, flag_value);
      seen  = 0;
      polls = 0;
      while (!seen && polls < 200) begin
        core = polls % 8;
        push_cmd(core, CMD_DROP, flag, tb_cycle);
        do_req(core, REQ_READ_SHARED, flag, idx);
        polls++;
        if (agent_data[core].exists(flag) && agent_data[core][flag][63:0] == 64'(round + 1)) begin
          seen = 1;
          push_cmd(core + 8, CMD_DROP, payload, tb_cycle);
          do_req(core + 8, REQ_READ_SHARED, payload, idx);
          tb_check(agent_data[core+8].exists(payload) && agent_data[core+8][payload] ==
                       payload_value, $sformatf(
                   "payload and flag round %0d: agent %0d saw the new flag, then agent %0d read payload %h, written %h",
                   round,
                   core,
                   core + 8,
                   agent_data[core+8].exists(payload) ? agent_data[core+8][payload] : '0,
                   payload_value
                   ));
        end
      end
      tb_check(seen, $sformatf("payload and flag round %0d: the flag never changed", round));
      wait_idle();
      // a poller left owning the flag is made a sharer, so its next poll is not from the owner
      for (int c = 0; c < 8; c++)
      if (state_of(c, flag) inside {GS_E, GS_M}) do_req(15, REQ_READ_SHARED, flag, idx);
    end
  endtask

  // Two I/O agents write lines A and B in opposite orders, with the first write of each held
  // back, many times over
  task automatic t_io_crossed(output string reason);
    line_addr_t a;
    line_addr_t b;
    int idx;
    reason = "";
    a = make_line(710, 1);
    b = make_line(711, 1);
    for (int round = 0; round < 24; round++) begin
      fab_hold_next[IO0][CH_REQ] += 10 + $urandom_range(40);
      fab_hold_next[IO1][CH_REQ] += 10 + $urandom_range(40);
      if (round % 3 == 1) fab_hold_next[IO0][CH_DAT] += $urandom_range(30);
      if (round % 3 == 2) fab_hold_next[IO1][CH_DAT] += $urandom_range(30);
      push_io(IO0, (round % 4 == 3) ? REQ_IO_WRITE_PARTIAL : REQ_IO_WRITE, a, random_line());
      push_io(IO0, REQ_IO_WRITE, b, random_line());
      push_io(IO1, REQ_IO_WRITE, b, random_line());
      push_io(IO1, (round % 4 == 1) ? REQ_IO_WRITE_PARTIAL : REQ_IO_WRITE, a, random_line());
      if (round % 6 == 5) begin
        push_req(round % 16, REQ_READ_SHARED, a, tb_cycle);
        push_req((round + 1) % 16, REQ_READ_UNIQUE, b, tb_cycle);
      end
      wait_idle();
    end
    // cores read what the last writes left
    do_req(3, REQ_READ_UNIQUE, a, idx);
    do_req(4, REQ_READ_UNIQUE, b, idx);
  endtask

  // One agent's writes to this slice interleaved with writes to three other slices, which reach
  // this slice as misrouted requests and are refused. This slice must see its own numbering only,
  // past the wrap at 256.
  task automatic t_io_seq_slices(output string reason);
    int own;
    int others;
    int idx;
    int n;
    line_addr_t l;
    reason = "";
    own = 0;
    others = 0;
    n = 0;
    while (own < 300) begin
      if ($urandom_range(3) == 0) begin
        l = make_line($urandom_range(5) * 3, 8, (knob_slice + 1 + $urandom_range(2)) % 16);
        push_io(IO0, REQ_IO_WRITE, l, random_line());
        others++;
      end else begin
        l = make_line($urandom_range(5) * 3, 8);
        push_io(IO0, ($urandom_range(2) == 0) ? REQ_IO_WRITE_PARTIAL : REQ_IO_WRITE, l,
                random_line(), {$urandom, $urandom});
        own++;
      end
      if ($urandom_range(7) == 0) push_io(IO0, REQ_IO_READ, make_line($urandom_range(5) * 3, 8));
      n++;
      // keep the command queue short so the agent's window of 8 stays full
      while (agent_cmd_q[IO0].size() > 4) @(posedge clk);
    end
    wait_idle();
    tb_check(tb_top.u_fabric.rsp_err_count == others, $sformatf(
             "io_seq: %0d RSP_ERR for %0d writes to other slices",
             tb_top.u_fabric.rsp_err_count,
             others
             ));
    tb_check(tb_top.g_io[0].u_agent.next_seq[knob_slice] == io_seq_t'(own), $sformatf(
             "io_seq: the agent numbered %0d writes to this slice", own));
    wait_cycles(10);
    expect_count(ERR_SLICE, others, "io_seq");
    for (int k = 0; k < 6; k++) do_req(k, REQ_READ_SHARED, make_line(k * 3, 8), idx);
  endtask

  // Partial writes over a dirty line, a clean owner and an uncached line
  task automatic t_io_partial_dirty(output string reason);
    line_addr_t l;
    line_data_t owner_data;
    line_data_t write_data;
    line_be_t be;
    int idx;
    int word;
    reason = "";
    for (int k = 0; k < 6; k++) begin
      l = make_line(720 + k, 1);
      if (k % 3 != 2) do_req(1 + k, REQ_READ_UNIQUE, l, idx);
      if (k % 3 == 0) begin
        store_word(1 + k, l, 64'hD1D1_0000_0000_0000 + 64'(k), word);
        store_word(1 + k, l, 64'hD2D2_0000_0000_0000 + 64'(k), word);
      end
      owner_data = golden_read(l);
      write_data = random_line();
      // k >= 3 leaves beat 1 without an enabled byte
      be = {$urandom, $urandom};
      if (k >= 3) be[63:32] = '0;
      io_req((k % 2 == 0) ? IO0 : IO1, REQ_IO_WRITE_PARTIAL, l, write_data, be, '0, idx);
      tb_check(golden_read(l) == merge_line(owner_data, write_data, be), $sformatf(
               "partial write %0d: line %h holds %h, expected the write's bytes over %h",
               k,
               l,
               golden_read(l),
               owner_data
               ));
      expect_state(1 + k, l, GS_I, "owner after a partial I/O write");
      do_req(12, REQ_READ_SHARED, l, idx);
      tb_check(agent_data[12].exists(l) && agent_data[12][l] == merge_line(
               owner_data, write_data, be), $sformatf(
               "partial write %0d: a core reads %h", k, agent_data[12].exists(l) ?
                   agent_data[12][l] : '0));
    end
  endtask

  // I/O reads of a modified, a clean owned and a shared line; an owner keeps its state
  task automatic t_io_read_modified(output string reason);
    line_addr_t l;
    line_data_t owned;
    int idx;
    int word;
    reason = "";
    for (int k = 0; k < 3; k++) begin
      l = make_line(730 + k, 1);
      if (k < 2) do_req(5, REQ_READ_UNIQUE, l, idx);
      else begin
        do_req(5, REQ_READ_SHARED, l, idx);
        do_req(6, REQ_READ_SHARED, l, idx);
      end
      if (k == 0) store_word(5, l, 64'hABCD_EF01_2345_6789, word);
      owned = golden_read(l);
      io_req((k == 1) ? IO1 : IO0, REQ_IO_READ, l, '0, '0, '0, idx);
      tb_check(tb_top.g_io[0].u_agent.read_data.exists(idx) ||
                   tb_top.g_io[1].u_agent.read_data.exists(idx), $sformatf(
               "I/O read %0d: no data", k));
      if (tb_top.g_io[0].u_agent.read_data.exists(idx))
        tb_check(tb_top.g_io[0].u_agent.read_data[idx] == owned, $sformatf(
                 "I/O read %0d: read %h, the line is %h",
                 k,
                 tb_top.g_io[0].u_agent.read_data[idx],
                 owned
                 ));
      if (tb_top.g_io[1].u_agent.read_data.exists(idx))
        tb_check(tb_top.g_io[1].u_agent.read_data[idx] == owned, $sformatf(
                 "I/O read %0d: read %h, the line is %h",
                 k,
                 tb_top.g_io[1].u_agent.read_data[idx],
                 owned
                 ));
      expect_state(5, l, (k == 0) ? GS_M : (k == 1) ? GS_E : GS_S, "owner after an I/O read");
      // the directory still names the owner, so the next reader is forwarded to it
      do_req(7, REQ_READ_SHARED, l, idx);
      expect_grant(idx, GS_S, (k < 2) ? 5 : HOME, 0, "reader after an I/O read");
    end
  endtask

  // Line k of a directory set: an SF set, or in MD a directory-cache set
  function automatic line_addr_t ue_line(int set, int k);
    return tb_variant_md != 0 ? make_md_line(set, k) : make_line(set, k);
  endfunction

  // Uncorrectable directory error found while a transaction to the set is in flight. Set S has
  // line A (the transaction's), B and E (later misses), and C and D held Modified elsewhere.
  task automatic t_dir_ue(int point, output string reason);
    line_addr_t a;
    line_addr_t b;
    line_addr_t c;
    line_addr_t d;
    int idx;
    int word;
    int first;
    int before_a;
    int before_b;
    int before_c;
    int set;
    reason = "";
    set = 150 + point;
    a = ue_line(set, 1);
    b = ue_line(set, 2);
    c = ue_line(set, 3);
    d = ue_line(set, 4);

    // A is allocated first, so it takes the set's first way whichever entry of the next row
    // written the injection picks; then C and D are made Modified in agents 9 and 10
    case (point)
      1: for (int s = 5; s < 8; s++) do_req(s, REQ_READ_SHARED, a, idx);
      default: begin
        do_req(1, REQ_READ_UNIQUE, a, idx);
        store_word(1, a, 64'hA0A0_0000_0000_0000 + 64'(point), word);
      end
    endcase
    do_req(9, REQ_READ_UNIQUE, c, idx);
    store_word(9, c, 64'hC0C0_C0C0_0000_0001, word);
    do_req(10, REQ_READ_UNIQUE, d, idx);
    store_word(10, d, 64'hD0D0_D0D0_0000_0001, word);
    wait_cycles(20);

    // the injection, and the transaction on A whose entry takes it
    reg_write(REG_INJECT, 32'h2);
    if (point == 3) fab_hold_next[15][CH_RSP] += 150;
    case (point)
      // forward outstanding: ReadShared to a dirty owner whose snoop is held
      0, 4: begin
        fab_hold_next[1][CH_SNP] += 300;
        push_req(2, REQ_READ_SHARED, a, tb_cycle);
      end
      // invalidations outstanding: ReadUnique to three sharers whose Invs are held
      1: begin
        for (int s = 5; s < 8; s++) fab_hold_next[s][CH_SNP] += 300;
        push_req(2, REQ_READ_UNIQUE, a, tb_cycle);
      end
      // dirty data being pulled: a partial I/O write over a dirty owner whose answer is held
      2: begin
        fab_hold_next[1][CH_DAT] += 300;
        push_io(IO0, REQ_IO_WRITE_PARTIAL, a, random_line(), {32'h0, 32'hFFFF_0000});
      end
      // requests chained behind it on the same line, arriving in a known order
      default: begin
        fab_hold_next[1][CH_SNP] += 200;
        push_req(2, REQ_READ_UNIQUE, a, tb_cycle);
        for (int k = 3; k < 6; k++) begin
          wait_cycles(15);
          push_req(k, (k == 4) ? REQ_READ_UNIQUE : REQ_READ_SHARED, a, tb_cycle);
        end
      end
    endcase
    wait_cycles(40);
    before_a = invwb_of(a);
    before_b = invwb_of(b);
    before_c = invwb_of(c);

    if (point == 4) begin
      // the next lookup of the set hits a good way: it is served as usual and finds the error
      before_c = invwb_of(c);
      do_req(12, REQ_READ_SHARED, c, idx);
      expect_grant(idx, GS_S, 9, 0, "hit that finds the error");
      tb_check(invwb_of(c) == before_c, "hit that finds the error: INV_WB sent");
      wait_cycles(10);
      expect_log(ERR_DIR_UE, 1, c, 12, 1, 0, "hit that finds the error");
      before_b = invwb_of(b);
      fab_hold_next[15][CH_RSP] += 150;
      do_req(8, REQ_READ_SHARED, b, idx);
      expect_broadcast(b, before_b, "miss after a hit found the error");
      wait_idle();
      before_a = invwb_of(a);
      fab_hold_next[15][CH_RSP] += 150;
      do_req(11, REQ_READ_UNIQUE, a, idx);
      expect_broadcast(a, before_a, "line whose entry was lost");
    end else if (point != 3) begin
      // the next lookup of the set (a miss on B) finds the error while the transaction is open
      tb_check(!tb_idle(), "directory error: the transaction ended before the error was found");
      // agent 15 answers every broadcast late, so a grant made before all 16 answers shows
      fab_hold_next[15][CH_RSP] += 150;
      first = req_log.size();
      push_req(8, REQ_READ_SHARED, b, tb_cycle);
      wait_rec(8, b, first, idx);
      expect_broadcast(b, before_b, "miss that finds the error");
      expect_grant(idx, GS_E, HOME, 0, "miss that finds the error");
      wait_idle();
      wait_cycles(10);
      expect_log(ERR_DIR_UE, 1, b, 8, 1, 0, "miss that finds the error");

      // the line whose entry was lost broadcasts on its next lookup
      // with the invalidations done agent 2 owns A, and its dirty copy must be used
      if (point == 1) store_word(2, a, 64'hA2A2_0000_0000_0001, word);
      before_a = invwb_of(a);
      fab_hold_next[15][CH_RSP] += 150;
      do_req(11, REQ_READ_UNIQUE, a, idx);
      expect_broadcast(a, before_a, "line whose entry was lost");
      expect_grant(idx, GS_E, HOME, 0, "line whose entry was lost");
    end else begin
      // the chain successor looks up its own line and finds the error; its grant installs the
      // line again, so the requests behind it hit
      wait_idle();
      expect_broadcast(a, before_a, "chained request that finds the error");
      wait_cycles(10);
      expect_log(ERR_DIR_UE, 1, a, 3, 1, 0, "chained request that finds the error");
    end

    // lines of the set that hit a good way are served as usual, Modified ones by a forward
    before_c = invwb_of(c);
    if (point != 4) begin
      do_req(12, REQ_READ_SHARED, c, idx);
      expect_grant(idx, GS_S, 9, 0, "hit in a degraded set");
    end
    do_req(13, REQ_READ_UNIQUE, d, idx);
    expect_grant(idx, GS_M, 10, 0, "hit in a degraded set");
    tb_check(invwb_of(c) == before_c && invwb_of(d) == 0, "hit in a degraded set: INV_WB sent");

    // later misses broadcast too, and the error is logged once
    before_b = invwb_of(ue_line(set, 6));
    fab_hold_next[15][CH_RSP] += 150;
    do_req(14, REQ_READ_SHARED, ue_line(set, 6), idx);
    expect_broadcast(ue_line(set, 6), before_b, "later miss in a degraded set");
    wait_idle();
    wait_cycles(10);
    expect_count(ERR_DIR_UE, 1, "degraded set");
  endtask

  // RAS

  // Error logs per class: first error captured, overflow, count, clear and interrupt enable
  task automatic t_ras_logs(output string reason);
    line_addr_t l;
    line_addr_t other[3];
    int idx;
    int word;
    logic [31:0] data;
    rsp_msg_t stray;
    reason = "";

    // ERR_SLICE from three agents
    for (int k = 0; k < 3; k++) begin
      other[k] = make_line(750 + k, 1, (knob_slice + 1 + k) % 16);
      do_req(5 + k, REQ_READ_SHARED, other[k], idx);
    end

    // ERR_PROTO: a refused opcode first, then stray answers
    l = make_line(760, 1);
    do_req(IO1, REQ_READ_UNIQUE, l, idx);
    stray = '0;
    stray.src = 5'd9;
    stray.tgt = HOME_ID;
    stray.opcode = RSP_COMP_ACK;
    stray.txn = 8'd5;
    stray.home_txn = trk_id_t'(5);
    agent_send(9, msg_rsp(stray));
    stray.src = 5'd10;
    stray.opcode = RSP_SNP_RESP;
    stray.txn = 8'd6;
    stray.home_txn = trk_id_t'(6);
    agent_send(10, msg_rsp(stray));
    wait_idle();

    // ERR_DIR_CE
    reg_write(REG_INJECT, 32'h1);
    do_req(1, REQ_READ_UNIQUE, make_line(761, 1), idx);
    do_req(2, REQ_READ_SHARED, make_line(761, 1), idx);

    // ERR_AXI_RD twice
    tb_top.u_mem.rerr_lines[make_line(762, 1)] = 1;
    if (tb_variant_md == 0) expect_poison[make_line(762, 1)] = 1;
    do_req(3, REQ_READ_SHARED, make_line(762, 1), idx);
    tb_top.u_mem.rerr_lines[make_line(763, 1)] = 1;
    if (tb_variant_md == 0) expect_poison[make_line(763, 1)] = 1;
    do_req(4, REQ_READ_SHARED, make_line(763, 1), idx);

    // ERR_AXI_WR: the write-back of a dirty line after a forward
    l = make_line(764, 1);
    do_req(6, REQ_READ_UNIQUE, l, idx);
    store_word(6, l, 64'h5151_0000_0000_0001, word);
    tb_top.u_mem.berr_lines[l] = 1;
    do_req(7, REQ_READ_SHARED, l, idx);
    wait_idle();
    tb_top.wait_axi_quiet();
    wait_cycles(10);

    expect_log(ERR_SLICE, 1, other[0], 5, 3, 1, "logs");
    expect_log(ERR_PROTO, 0, '0, IO1, 3, 1, "logs");
    expect_log(ERR_DIR_CE, 1, make_line(761, 1), 2, 1, 0, "logs");
    expect_log(ERR_AXI_RD, 1, make_line(762, 1), HOME, 2, 1, "logs");
    expect_log(ERR_AXI_WR, 1, l, HOME, 1, 0, "logs");
    // in MD both failed reads supplied their line's state, so each is also a metadata error
    if (tb_variant_md != 0) expect_count(ERR_META, 2, "logs");
    for (int c = int'(ERR_DIR_UE); c < NUM_ERR_CLS; c++) begin
      if (c == int'(ERR_AXI_RD) || c == int'(ERR_AXI_WR)) continue;
      if (c == int'(ERR_META) && tb_variant_md != 0) continue;
      expect_reg(reg_err(c, 2), 32'd0, 32'hC000_0000, $sformatf("logs class %0d idle", c));
      expect_count(err_class_e'(c), 0, "logs");
    end
    expect_reg(REG_IRQ_STATUS, (tb_variant_md != 0) ? 32'hB7 : 32'h37, 32'hFF, "logs IRQ_STATUS");

    // interrupt follows VALID and its enable
    tb_check(!tb_top.home_irq, "logs: interrupt with no enable set");
    reg_write(REG_IRQ_ENABLE, 32'h20);
    wait_cycles(2);
    tb_check(tb_top.home_irq, "logs: no interrupt with ERR_AXI_WR enabled");
    reg_write(REG_IRQ_STATUS, 32'h20);
    wait_cycles(2);
    tb_check(!tb_top.home_irq, "logs: interrupt stays after its log was cleared");
    expect_reg(REG_IRQ_STATUS, (tb_variant_md != 0) ? 32'h97 : 32'h17, 32'hFF,
               "logs IRQ_STATUS after one clear");
    reg_write(REG_IRQ_ENABLE, 32'h08);
    wait_cycles(2);
    tb_check(!tb_top.home_irq, "logs: interrupt for a class with no error");
    reg_write(REG_IRQ_ENABLE, 32'hFF);
    wait_cycles(2);
    tb_check(tb_top.home_irq, "logs: no interrupt with every class enabled");

    // clearing leaves the counts, writing a count clears it
    reg_write(REG_IRQ_STATUS, 32'hFF);
    wait_cycles(2);
    tb_check(!tb_top.home_irq, "logs: interrupt after every log was cleared");
    for (int c = 0; c < NUM_ERR_CLS; c++)
      expect_reg(reg_err(c, 2), 32'd0, 32'hC000_0000, $sformatf("logs class %0d cleared", c));
    expect_count(ERR_SLICE, 3, "logs after clear");
    expect_count(ERR_AXI_RD, 2, "logs after clear");
    reg_write(reg_err(int'(ERR_SLICE), 3), 32'hFFFF_FFFF);
    expect_count(ERR_SLICE, 0, "logs after writing the count");

    // a new error is captured afresh
    do_req(12, REQ_READ_SHARED, make_line(765, 1, (knob_slice + 7) % 16), idx);
    wait_cycles(10);
    expect_log(ERR_SLICE, 1, make_line(765, 1, (knob_slice + 7) % 16), 12, 1, 0, "logs after clear");
    tb_check(tb_top.home_irq, "logs: no interrupt for a new error");
    reg_write(REG_IRQ_ENABLE, 32'h0);
    wait_cycles(2);
    tb_check(!tb_top.home_irq, "logs: interrupt with every enable cleared");
    reg_read(REG_STATUS, data);
    tb_check(data[15:8] == 8'd0, $sformatf("logs: STATUS.ACTIVE %0d when idle", data[15:8]));
  endtask

  // Event counters against the reference model and the port counts
  task automatic t_ras_counters(output string reason);
    int idx;
    int word;
    int drops;
    longint req0;
    longint retry0;
    longint grant0;
    longint err0;
    longint fwd0;
    longint inv0;
    longint ar0;
    longint aw0;
    int hits0;
    int misses0;
    line_addr_t l;
    reason = "";

    // requests one at a time, so each heads its chain at allocation and reads speculatively
    // The pause lets the CompAck of each grant reach the home first. A request that arrives
    // before it is chained, reads from D3 and has no speculative read to drop.
    for (int i = 0; i < 8; i++) begin
      l = make_line(770 + i, 1);
      do_req(i, REQ_READ_UNIQUE, l, idx);
      if (i % 2 == 0) store_word(i, l, 64'h7777_0000_0000_0000 + 64'(i), word);
      wait_cycles(30);
      do_req(i + 8, REQ_READ_SHARED, l, idx);
      wait_cycles(30);
      do_req((i + 3) % 16, REQ_READ_SHARED, l, idx);
      wait_cycles(30);
      do_req((i + 5) % 16, REQ_READ_UNIQUE, l, idx);
      wait_cycles(30);
      do_req((i + 6) % 16, REQ_READ_UNIQUE, l, idx);
      wait_cycles(30);
    end
    do_req(2, REQ_READ_SHARED, make_line(780, 1, (knob_slice + 1) % 16), idx);
    wait_idle();
    tb_top.wait_axi_quiet();
    drops = tb_top.u_mon.model.row_hits[wf_tb_ref_model::ROW_RS_FWD] +
        tb_top.u_mon.model.row_hits[wf_tb_ref_model::ROW_RU_FWD];
    expect_reg(reg_evt(int'(PERF_REQ_ACCEPT)), 32'(tb_top.u_fabric.req_sent_count -
               tb_top.u_fabric.retry_ack_count - tb_top.u_fabric.rsp_err_count), '1, "REQ_ACCEPT");
    expect_reg(reg_evt(int'(PERF_REQ_RETRY)), 32'(tb_top.u_fabric.retry_ack_count), '1,
               "REQ_RETRY");
    expect_reg(reg_evt(int'(PERF_CREDIT_GRANT)), 32'(tb_top.u_fabric.credit_grant_count), '1,
               "CREDIT_GRANT");
    expect_reg(reg_evt(int'(PERF_DIR_HIT)), 32'(tb_top.u_mon.model.dir_hits), '1, "DIR_HIT");
    expect_reg(reg_evt(int'(PERF_DIR_MISS)), 32'(tb_top.u_mon.model.dir_misses), '1, "DIR_MISS");
    expect_reg(reg_evt(int'(PERF_SNP_FWD)), 32'(tb_top.u_fabric.fwd_count), '1, "SNP_FWD");
    expect_reg(reg_evt(int'(PERF_SNP_INV)), 32'(tb_top.u_fabric.inv_count +
               tb_top.u_fabric.invwb_count), '1, "SNP_INV");
    expect_reg(reg_evt(int'(PERF_MEM_READ)), 32'(tb_top.u_mem.ar_count), '1, "MEM_READ");
    expect_reg(reg_evt(int'(PERF_MEM_WRITE)), 32'(tb_top.u_mem.aw_count), '1, "MEM_WRITE");
    expect_reg(reg_evt(int'(PERF_SPEC_DROP)), 32'(drops), '1, "SPEC_DROP");
    expect_reg(reg_evt(int'(PERF_DIR_PARK)), 32'd0, '1, "DIR_PARK");
    expect_reg(reg_evt(int'(PERF_EVICT)), 32'd0, '1, "EVICT");
    tb_check(tb_top.u_mon.model.dir_hits >= 30 && drops >= 8 && tb_top.u_fabric.inv_count >= 8,
             "counters: too few hits, forwards or invalidations in the traffic");

    // every counter clears on a write
    for (int e = 0; e < NUM_PERF; e++) begin
      reg_write(reg_evt(e), 32'd0);
      expect_reg(reg_evt(e), 32'd0, '1, $sformatf("event counter %0d after clearing", e));
    end

    // a burst that exhausts the tracker: misses only, with retries and grants
    req0 = tb_top.u_fabric.req_sent_count;
    retry0 = tb_top.u_fabric.retry_ack_count;
    grant0 = tb_top.u_fabric.credit_grant_count;
    err0 = tb_top.u_fabric.rsp_err_count;
    fwd0 = tb_top.u_fabric.fwd_count;
    inv0 = tb_top.u_fabric.inv_count + tb_top.u_fabric.invwb_count;
    ar0 = tb_top.u_mem.ar_count;
    aw0 = tb_top.u_mem.aw_count;
    hits0 = tb_top.u_mon.model.dir_hits;
    misses0 = tb_top.u_mon.model.dir_misses;
    knob_axi_fixed_lat = 400;
    for (int a = 0; a < NUM_CACHE_AGENTS; a++)
      for (int i = 0; i < 9; i++) push_req(a, REQ_READ_SHARED, make_line(800 + a * 9 + i, 2), tb_cycle);
    wait_idle();
    tb_top.wait_axi_quiet();
    knob_axi_fixed_lat = 0;
    expect_reg(reg_evt(int'(PERF_REQ_ACCEPT)), 32'(tb_top.u_fabric.req_sent_count - req0 -
               (tb_top.u_fabric.retry_ack_count - retry0) - (tb_top.u_fabric.rsp_err_count - err0)),
               '1, "REQ_ACCEPT in the burst");
    expect_reg(reg_evt(int'(PERF_REQ_RETRY)), 32'(tb_top.u_fabric.retry_ack_count - retry0), '1,
               "REQ_RETRY in the burst");
    expect_reg(reg_evt(int'(PERF_CREDIT_GRANT)), 32'(tb_top.u_fabric.credit_grant_count - grant0),
               '1, "CREDIT_GRANT in the burst");
    expect_reg(reg_evt(int'(PERF_DIR_HIT)), 32'(tb_top.u_mon.model.dir_hits - hits0), '1,
               "DIR_HIT in the burst");
    expect_reg(reg_evt(int'(PERF_DIR_MISS)), 32'(tb_top.u_mon.model.dir_misses - misses0), '1,
               "DIR_MISS in the burst");
    expect_reg(reg_evt(int'(PERF_SNP_FWD)), 32'(tb_top.u_fabric.fwd_count - fwd0), '1,
               "SNP_FWD in the burst");
    expect_reg(reg_evt(int'(PERF_SNP_INV)), 32'(tb_top.u_fabric.inv_count +
               tb_top.u_fabric.invwb_count - inv0), '1, "SNP_INV in the burst");
    expect_reg(reg_evt(int'(PERF_MEM_READ)), 32'(tb_top.u_mem.ar_count - ar0), '1,
               "MEM_READ in the burst");
    expect_reg(reg_evt(int'(PERF_MEM_WRITE)), 32'(tb_top.u_mem.aw_count - aw0), '1,
               "MEM_WRITE in the burst");
    expect_reg(reg_evt(int'(PERF_SPEC_DROP)), 32'd0, '1, "SPEC_DROP in the burst");
    tb_check(tb_top.u_fabric.retry_ack_count - retry0 > 0, "counters: the burst had no retries");
  endtask

  // Poison per beat from memory, and from I/O write data to WUSER and back
  task automatic t_poison_beats(output string reason);
    line_addr_t l;
    int idx;
    reason = "";

    // RUSER poison on one beat of a read: only that beat of COMP_DATA is poisoned, and it is
    // not logged again
    for (int k = 0; k < 2; k++) begin
      l = make_line(780 + k, 1);
      tb_top.u_mem.poison_store[l] = (k == 0) ? 2'b10 : 2'b01;
      expect_poison[l] = 1;
      do_req(2 + k, REQ_READ_SHARED, l, idx);
      tb_check(req_log[idx].poison, $sformatf("poison from memory on beat %0d: not delivered", 1 - k
               ));
    end
    l = make_line(782, 1);
    tb_top.u_mem.poison_store[l] = 2'b11;
    expect_poison[l] = 1;
    io_req(IO0, REQ_IO_READ, l, '0, '0, '0, idx);
    tb_check(req_log[idx].poison, "poison from memory: I/O read not poisoned");

    // a poisoned I/O write beat reaches WUSER, and comes back on the next read
    for (int k = 0; k < 3; k++) begin
      l = make_line(784 + k, 1);
      io_req(IO1, (k == 2) ? REQ_IO_WRITE_PARTIAL : REQ_IO_WRITE, l, random_line(), '1,
             (k == 0) ? 2'b01 : 2'b10, idx);
      tb_top.wait_axi_quiet();
      tb_check(tb_top.u_mem.poison_store.exists(l) &&
                   tb_top.u_mem.poison_store[l] == ((k == 0) ? 2'b01 : 2'b10), $sformatf(
               "poisoned I/O write %0d: memory poison %b",
               k,
               tb_top.u_mem.poison_store.exists(l) ? tb_top.u_mem.poison_store[l] : 2'b00
               ));
      expect_poison[l] = 1;
      do_req(5 + k, REQ_READ_SHARED, l, idx);
      tb_check(req_log[idx].poison, $sformatf("poisoned I/O write %0d: read back clean", k));
    end
    wait_cycles(10);
    expect_count(ERR_AXI_RD, 0, "poison from memory");
  endtask

  // A slot poisoned by a read error must not poison a later partial write into it
  task automatic t_poison_slot_reuse(output string reason);
    line_addr_t l;
    int written;
    int leaked;
    reason = "";
    knob_axi_fixed_lat = 300;
    for (int a = 0; a < NUM_CACHE_AGENTS; a++)
    for (int i = 0; i < 6; i++) begin
      l = make_line(850 + a * 6 + i, 2);
      tb_top.u_mem.rerr_lines[l] = 1;
      // in MD the read supplies the state, so the line is read again clean after the broadcast
      if (tb_variant_md == 0) expect_poison[l] = 1;
      push_req(a, REQ_READ_SHARED, l, tb_cycle);
    end
    wait_idle();
    knob_axi_fixed_lat = 0;

    // partial writes with clean data over clean lines, every beat with enabled bytes
    for (int i = 0; i < 96; i++)
      push_io((i % 2 == 0) ? IO0 : IO1, REQ_IO_WRITE_PARTIAL, make_line(950 + i, 2), random_line(),
              {16'h0FF0, 16'h00FF, 16'hF000, 16'h000F});
    wait_idle();
    tb_top.wait_axi_quiet();
    written = 0;
    leaked = 0;
    for (int i = 0; i < 96; i++) begin
      l = make_line(950 + i, 2);
      if (!tb_top.u_mem.poison_store.exists(l)) continue;
      written++;
      if (tb_top.u_mem.poison_store[l] != 2'b00) leaked++;
    end
    tb_check(written == 96, $sformatf("slot reuse: %0d of 96 partial writes reached memory", written
             ));
    tb_check(leaked == 0, $sformatf(
             "slot reuse: %0d of 96 clean partial writes reached memory poisoned", leaked));
  endtask

  // Granted requests for another slice, spent while the tracker is full, must give their
  // reserved entry back: more of them than the pool has entries
  task automatic t_retry_other_slice(output string reason);
    logic [31:0] status;
    int first;
    int worst;
    int wrong;
    reason = "";
    knob_axi_fixed_lat = 250;
    wrong = 0;
    for (int wave = 0; wave < 14; wave++) begin
      for (int a = 1; a < NUM_CACHE_AGENTS; a++)
      for (int i = 0; i < 8; i++)
      push_req(a, REQ_READ_SHARED, make_line(1000 + (wave % 2) * 200 + a * 8 + i, 2), tb_cycle);
      wait_cycles(30);
      for (int i = 0; i < 10; i++) begin
        push_req(0, REQ_READ_SHARED, make_line(1400 + wave * 10 + i, 2, (knob_slice + 1 + i % 15) %
                                     16), tb_cycle);
        wrong++;
      end
      wait_idle();
    end
    knob_axi_fixed_lat = 0;
    $display("retry_other_slice: %0d requests for other slices, %0d of them sent granted", wrong,
             granted_other_slice);
    tb_top.wait_axi_quiet();
    reg_read(REG_STATUS, status);
    tb_check(status[15:8] == 8'd0, $sformatf(
             "retry_other_slice: STATUS.ACTIVE %0d with nothing in flight", status[15:8]));
    tb_check(tb_top.u_fabric.rsp_err_count == wrong, $sformatf(
             "retry_other_slice: %0d RSP_ERR for %0d requests", tb_top.u_fabric.rsp_err_count, wrong
             ));

    // the whole pool is still there: a full burst runs with at most one retry each
    first = req_log.size();
    knob_axi_fixed_lat = 250;
    for (int a = 0; a < NUM_CACHE_AGENTS; a++)
      for (int i = 0; i < 8; i++) push_req(a, REQ_READ_SHARED, make_line(1700 + a * 8 + i, 2), tb_cycle);
    wait_idle();
    knob_axi_fixed_lat = 0;
    worst = 0;
    for (int i = first; i < req_log.size(); i++) if (req_log[i].retries > worst) worst = req_log[i].retries;
    tb_check(worst <= 1, $sformatf("retry_other_slice: a request was retried %0d times", worst));
    tb_check(req_log.size() - first == 128, "retry_other_slice: burst incomplete");
  endtask

  // The same with the I/O agent spending its grants on reads of other slices, more of them than
  // its pool reserves entries
  task automatic t_retry_granted_other_slice(output string reason);
    logic [31:0] status;
    int first;
    int retried;
    int presented;
    reason = "";
    knob_axi_fixed_lat = 400;
    for (int wave = 0; wave < 3; wave++) begin
      // The reads of the caching agents take the shared entries one per cycle at the REQ port,
      // so the I/O reads go out only once every one of them has been presented, and well before
      // the first completes. Twelve of the twenty then find the pool full, more than the six
      // grants the agent spends elsewhere.
      first = req_log.size();
      for (int a = 1; a < NUM_CACHE_AGENTS; a++)
      for (int i = 0; i < 8; i++)
      push_req(a, REQ_READ_SHARED, make_line(1000 + (wave % 2) * 200 + a * 8 + i, 2), tb_cycle);
      presented = 0;
      for (int guard = 0; guard < 1000 && presented < 120; guard++) begin
        wait_cycles(1);
        presented = 0;
        for (int i = first; i < req_log.size(); i++) if (req_log[i].sends > 0) presented++;
      end
      tb_check(presented == 120, $sformatf(
               "granted other slice: wave %0d presented only %0d of 120 reads", wave, presented));
      wait_cycles(10);
      retried = 0;
      for (int i = first; i < req_log.size(); i++) if (req_log[i].retries > 0) retried++;
      tb_check(retried > 0, $sformatf(
               "granted other slice: wave %0d left room in the shared entries", wave));
      tb_top.g_io[0].u_agent.redirect_grants = 6;
      for (int i = 0; i < 20; i++) push_io(IO0, REQ_IO_READ, make_line(1300 + wave * 24 + i, 2));
      wait_idle();
      tb_check(tb_top.g_io[0].u_agent.redirect_grants == 0, $sformatf(
               "granted other slice: wave %0d spent only %0d of 6 grants on other slices",
               wave,
               6 - tb_top.g_io[0].u_agent.redirect_grants
               ));
      tb_top.g_io[0].u_agent.redirect_grants = 0;
    end
    knob_axi_fixed_lat = 0;
    tb_top.wait_axi_quiet();
    $display("retry_granted_other_slice: %0d granted requests for other slices",
             granted_other_slice);
    tb_check(granted_other_slice >= 18, $sformatf(
             "granted other slice: only %0d granted requests for other slices were sent",
             granted_other_slice));
    reg_read(REG_STATUS, status);
    tb_check(status[15:8] == 8'd0, $sformatf(
             "granted other slice: STATUS.ACTIVE %0d with nothing in flight", status[15:8]));

    // the I/O agent's reserved entries are all still there for its writes while the shared ones
    // are busy
    knob_axi_fixed_lat = 250;
    for (int a = 1; a < NUM_CACHE_AGENTS; a++)
      for (int i = 0; i < 8; i++) push_req(a, REQ_READ_SHARED, make_line(1700 + a * 8 + i, 2), tb_cycle);
    wait_cycles(30);
    first = req_log.size();
    for (int i = 0; i < int'(wf_cfg_pkg::IO_WRITE_WINDOW); i++) push_io(IO0, REQ_IO_WRITE, make_line(1400 + i, 2));
    wait_idle();
    knob_axi_fixed_lat = 0;
    retried = 0;
    for (int i = first; i < req_log.size(); i++)
      if (req_log[i].agent == IO0 && req_log[i].retries > 0) retried++;
    tb_check(retried == 0, $sformatf(
             "granted other slice: %0d of the I/O agent's writes were retried, its reserve leaked",
             retried));
  endtask

  // Unrelated requests while evictions run. The REQ port carries one request in every cycle.
  // Every tenth is a ReadShared that misses in one of 16 full sets and evicts a line of it,
  // and the others are hits in those same sets that take no way: a ReadShared forwarded to a
  // clean owner, a clean Victim from one of two sharers, and from the only sharer an Upgrade or,
  // three times in four, a ReadShared from another agent. Each hit is sent to a set that has an
  // eviction in flight where one is free to take. No two requests within four cycles go to one
  // directory bank, as the set index fold spreads real traffic, because a stream into one bank
  // runs at half rate whatever the evictions do. The mix leaves room on the inbound RSP channel,
  // which every request but a Victim and every eviction needs, and on the outbound DAT channel.
  // Slow snoop answers keep the evictions in flight.
  localparam int UNREL_SETS = 16;
  localparam int UNREL_SET_BASE = 1700;
  localparam int UNREL_MISS_EVERY = 10;
  localparam int UNREL_WARM = 200;
  localparam int UNREL_WINDOW = 600;
  localparam int UNREL_TAIL = 40;
  localparam int UNREL_BANK_SPREAD = 3;
  // A line gets its next request only this many cycles after its last transaction completed at
  // the ports, so the request never waits in the line's chain
  localparam int UNREL_SETTLE = 4;

  typedef enum int {
    UNREL_MISS,
    UNREL_FWD,
    UNREL_VICTIM,
    UNREL_UPGRADE,
    UNREL_SHARE
  } unrel_kind_e;

  typedef struct {
    unrel_kind_e kind;
    int          agent;
    int          owner;
    line_addr_t  line_addr;
    req_opcode_e opcode;
    longint      issue_cycle;
    bit          evict_in_set;
    int          rec;
  } unrel_req_t;

  unrel_req_t unrel_q[$];
  int unrel_open[line_addr_t];
  longint unrel_idle_seen[line_addr_t];
  longint eviction_invwb[line_addr_t][$];

  // Misses sent to each set and evictions seen starting in it. Every miss in a full set evicts
  // one line, so a set whose counts agree has no victim still to be chosen or announced, and a
  // line picked for a hit there cannot be evicted before the hit's lookup.
  int unrel_miss_sent[UNREL_SETS];
  int unrel_evict_seen[UNREL_SETS];

  always @(posedge clk) begin
    int set_offset;
    if (rst_n && tb_top.home_fab_snp_valid && tb_top.home_fab_snp.opcode == SNP_INV_WB &&
        tb_top.home_fab_snp.req_agent == HOME_ID) begin
      if (!eviction_invwb.exists(tb_top.home_fab_snp.line_addr)) begin
        set_offset = int'(sf_set_of(tb_top.home_fab_snp.line_addr)) - UNREL_SET_BASE;
        if (set_offset >= 0 && set_offset < UNREL_SETS) unrel_evict_seen[set_offset]++;
      end
      eviction_invwb[tb_top.home_fab_snp.line_addr].push_back(tb_cycle);
    end
  end

  function automatic bit line_evicting(line_addr_t line_addr);
    if (!tb_top.u_mon.model.lines.exists(line_addr)) return 0;
    return tb_top.u_mon.model.lines[line_addr].evict != null;
  endfunction

  function automatic bit set_evicting(line_addr_t set_lines[$]);
    foreach (set_lines[i]) if (line_evicting(set_lines[i])) return 1;
    return 0;
  endfunction

  // Records of the stream's requests, matched by agent, line and opcode as the agents log them
  function automatic void unrel_match(ref int seen);
    int key;
    for (; seen < req_log.size(); seen++) begin
      if (!unrel_open.exists(req_log[seen].line_addr)) continue;
      key = unrel_open[req_log[seen].line_addr];
      if (unrel_q[key].rec < 0 && unrel_q[key].agent == req_log[seen].agent &&
          unrel_q[key].opcode == req_log[seen].opcode)
        unrel_q[key].rec = seen;
    end
  endfunction

  function automatic bit unrel_busy(line_addr_t line_addr);
    int key;
    if (!tb_top.u_mon.model.line_idle(line_addr)) begin
      unrel_idle_seen.delete(line_addr);
      return 1;
    end
    if (unrel_open.exists(line_addr)) begin
      key = unrel_open[line_addr];
      if (unrel_q[key].rec < 0 || !req_log[unrel_q[key].rec].done) return 1;
      unrel_open.delete(line_addr);
    end
    if (!unrel_idle_seen.exists(line_addr)) unrel_idle_seen[line_addr] = tb_cycle;
    return tb_cycle - unrel_idle_seen[line_addr] < UNREL_SETTLE;
  endfunction

  function automatic bit unrel_bank_recent(int set_offset, int recent_banks[$]);
    foreach (recent_banks[i])
    if (recent_banks[i] == (UNREL_SET_BASE + set_offset) % DIR_BANKS) return 1;
    return 0;
  endfunction

  function automatic int first_agent(agent_vec_t vec);
    for (int a = 0; a < NUM_CACHE_AGENTS; a++) if (vec[a]) return a;
    return -1;
  endfunction

  // A hit that takes no way, from the line's directory state in the reference model
  function automatic bit unrel_pick_hit(line_addr_t line_addr, int next_agent,
                                        ref unrel_req_t r);
    dir_state_e state;
    agent_vec_t vec;
    int owner;
    if (!tb_top.u_mon.model.lines.exists(line_addr) || line_evicting(line_addr) ||
        eviction_invwb.exists(line_addr) || unrel_busy(line_addr))
      return 0;
    state = tb_top.u_mon.model.lines[line_addr].state;
    vec = tb_top.u_mon.model.lines[line_addr].vec;
    owner = first_agent(vec);
    r.line_addr = line_addr;
    r.owner = owner;
    r.rec = -1;
    if (state == DIR_E && owner >= 0 && state_of(owner, line_addr) == GS_E) begin
      for (int i = 0; i < NUM_CACHE_AGENTS; i++) begin
        r.agent = (next_agent + i) % NUM_CACHE_AGENTS;
        if (r.agent != owner && agent_cmd_q[r.agent].size() == 0) break;
      end
      if (r.agent == owner || agent_cmd_q[r.agent].size() != 0) return 0;
      r.kind = UNREL_FWD;
      r.opcode = REQ_READ_SHARED;
      return 1;
    end
    if (state != DIR_S || owner < 0 || state_of(owner, line_addr) != GS_S ||
        agent_cmd_q[owner].size() != 0)
      return 0;
    r.agent = owner;
    if ($countones(vec) > 1) begin
      r.kind = UNREL_VICTIM;
      r.opcode = REQ_VICTIM_CLEAN;
    end else if ($urandom_range(3) == 0) begin
      r.kind = UNREL_UPGRADE;
      r.opcode = REQ_UPGRADE;
    end else begin
      for (int i = 0; i < NUM_CACHE_AGENTS; i++) begin
        r.agent = (next_agent + i) % NUM_CACHE_AGENTS;
        if (r.agent != owner && agent_cmd_q[r.agent].size() == 0) break;
      end
      if (r.agent == owner || agent_cmd_q[r.agent].size() != 0) return 0;
      r.kind = UNREL_SHARE;
      r.opcode = REQ_READ_SHARED;
    end
    return 1;
  endfunction

  task automatic t_target_evict_unrelated(output string reason);
    line_addr_t set_lines[UNREL_SETS][$];
    int next_tag[UNREL_SETS];
    int line_turn[UNREL_SETS];
    int miss_set;
    int hit_set;
    int next_agent;
    int seen;
    int evictions_before;
    int calib;
    int idle_delay;
    longint t0;
    longint stream_end;
    unrel_req_t r;
    bit found;
    int s;
    int empty_cycles;
    int port_reqs;
    int retries;
    longint evict_open_sum;
    int evict_open_peak;
    logic [31:0] parks;
    logic [31:0] parks_after;
    int n_unrel;
    int n_unrel_on_time;
    int n_related;
    int n_not_hit;
    int n_miss;
    int n_window;
    int n_window_on_time;
    int n_in_evict_set;
    int worst_delay;
    int delay;
    real accept_rate;
    real lookup_rate;
    real unrel_rate;
    real evict_avg;
    int miss_every;
    int recent_banks[$];
    reason = "";
    miss_every = UNREL_MISS_EVERY;
    void'($value$plusargs("unrel_miss_every=%d", miss_every));

    // Full sets: lines 1 to 12 of each, owned clean by agents spread over the 16, and one in
    // three of them shared by a second agent
    for (s = 0; s < UNREL_SETS; s++) begin
      for (int w = 0; w < SF_WAYS; w++) begin
        set_lines[s].push_back(make_line(UNREL_SET_BASE + s, 1 + w));
        push_req((s * 5 + w) % NUM_CACHE_AGENTS, REQ_READ_UNIQUE, make_line(UNREL_SET_BASE + s,
                                                                            1 + w), tb_cycle);
      end
      next_tag[s] = 1 + SF_WAYS;
      line_turn[s] = 0;
      unrel_miss_sent[s] = 0;
      unrel_evict_seen[s] = 0;
    end
    wait_idle();
    for (s = 0; s < UNREL_SETS; s++)
      for (int w = 0; w < SF_WAYS; w += 3)
        push_req((s * 5 + w + 7) % NUM_CACHE_AGENTS, REQ_READ_SHARED, make_line(
                 UNREL_SET_BASE + s, 1 + w), tb_cycle);
    wait_idle();
    tb_top.wait_axi_quiet();

    // Lookup delay of a hit on the idle slice, the delay every hit of the stream must keep
    seen = req_log.size();
    push_req((UNREL_SET_BASE + 3) % NUM_CACHE_AGENTS, REQ_READ_SHARED,
             make_line(UNREL_SET_BASE, 2), tb_cycle);
    wait_idle();
    calib = -1;
    for (int i = seen; i < req_log.size(); i++)
    if (req_log[i].line_addr == make_line(UNREL_SET_BASE, 2)) calib = i;
    if (calib < 0 || req_log[calib].commit_cycle < 0) begin
      reason = "no lookup seen for the hit on the idle slice";
      return;
    end
    idle_delay = int'(req_log[calib].commit_cycle - req_log[calib].send_cycle);
    tb_top.wait_axi_quiet();

    // The stream
    unrel_q.delete();
    unrel_open.delete();
    unrel_idle_seen.delete();
    seen = req_log.size();
    evictions_before = tb_top.u_mon.model.evictions_started;
    read_event_count(PERF_DIR_PARK, parks);
    miss_set = 0;
    hit_set = 0;
    next_agent = 0;
    empty_cycles = 0;
    port_reqs = 0;
    retries = 0;
    evict_open_sum = 0;
    evict_open_peak = 0;
    stream_end = tb_cycle + UNREL_WARM + UNREL_WINDOW + UNREL_TAIL;
    // a request pushed now leaves its agent in the next cycle and reaches the port two later
    t0 = tb_cycle + UNREL_WARM + 3;
    while (tb_cycle < stream_end) begin
      @(posedge clk);
      unrel_match(seen);

      // what the window sees at the port
      if (tb_cycle >= t0 && tb_cycle < t0 + UNREL_WINDOW) begin
        if (tb_top.fab_home_req_valid) port_reqs++;
        else empty_cycles++;
        if (tb_top.home_fab_retry_valid && tb_top.fab_home_retry_ready &&
            tb_top.home_fab_retry.opcode == RTY_RETRY_ACK)
          retries++;
        evict_open_sum += tb_top.u_mon.model.evictions_open;
        if (tb_top.u_mon.model.evictions_open > evict_open_peak)
          evict_open_peak = tb_top.u_mon.model.evictions_open;
      end

      found = 0;
      if (unrel_q.size() % miss_every == 0) begin
        // a miss in the next full set, from the next agent that is free to send
        r.kind = UNREL_MISS;
        r.opcode = REQ_READ_SHARED;
        while (unrel_bank_recent(miss_set, recent_banks)) miss_set = (miss_set + 1) % UNREL_SETS;
        r.line_addr = make_line(UNREL_SET_BASE + miss_set, next_tag[miss_set]);
        r.owner = -1;
        r.rec = -1;
        for (int i = 0; i < NUM_CACHE_AGENTS && !found; i++) begin
          r.agent = (next_agent + i) % NUM_CACHE_AGENTS;
          found = (agent_cmd_q[r.agent].size() == 0);
        end
        if (found) begin
          s = miss_set;
          r.evict_in_set = set_evicting(set_lines[miss_set]);
          set_lines[miss_set].push_back(r.line_addr);
          next_tag[miss_set]++;
          unrel_miss_sent[miss_set]++;
          miss_set = (miss_set + 1) % UNREL_SETS;
        end
      end else begin
        // a hit, in a set with an eviction in flight when one has a line to take
        for (int pass = 0; pass < 2 && !found; pass++) begin
          for (int i = 0; i < UNREL_SETS && !found; i++) begin
            s = (hit_set + i) % UNREL_SETS;
            if (unrel_evict_seen[s] != unrel_miss_sent[s] || unrel_bank_recent(s, recent_banks))
              continue;
            if (pass == 0 && !set_evicting(set_lines[s])) continue;
            for (int j = 0; j < set_lines[s].size() && !found; j++) begin
              found = unrel_pick_hit(set_lines[s][(line_turn[s]+j)%set_lines[s].size()],
                                     next_agent, r);
              if (found) line_turn[s] = (line_turn[s] + j + 1) % set_lines[s].size();
            end
            if (found) begin
              r.evict_in_set = set_evicting(set_lines[s]);
              hit_set = (s + 1) % UNREL_SETS;
            end
          end
        end
      end
      if (!found) continue;

      recent_banks.push_back((UNREL_SET_BASE + s) % DIR_BANKS);
      if (recent_banks.size() > UNREL_BANK_SPREAD) void'(recent_banks.pop_front());
      r.issue_cycle = tb_cycle + 1;
      unrel_q.push_back(r);
      unrel_open[r.line_addr] = unrel_q.size() - 1;
      unrel_idle_seen.delete(r.line_addr);
      if (r.kind == UNREL_VICTIM) push_cmd(r.agent, CMD_EVICT, r.line_addr, tb_cycle + 1);
      else push_req(r.agent, r.opcode, r.line_addr, tb_cycle + 1);
      next_agent = (r.agent + 1) % NUM_CACHE_AGENTS;
    end
    wait_idle();
    unrel_match(seen);
    read_event_count(PERF_DIR_PARK, parks_after);

    // Judge every request that reached the port in the window
    n_unrel = 0;
    n_unrel_on_time = 0;
    n_related = 0;
    n_not_hit = 0;
    n_miss = 0;
    n_window = 0;
    n_window_on_time = 0;
    n_in_evict_set = 0;
    worst_delay = idle_delay;
    foreach (unrel_q[i]) begin
      tb_rec_t rec;
      bit related;
      if (unrel_q[i].rec < 0) begin
        tb_error($sformatf("target_evict_unrelated: no record of the %s to line %h",
                           unrel_q[i].opcode.name(), unrel_q[i].line_addr));
        continue;
      end
      rec = req_log[unrel_q[i].rec];
      if (rec.send_cycle < t0 || rec.send_cycle >= t0 + UNREL_WINDOW) continue;
      n_window++;
      delay = (rec.commit_cycle < 0) ? 1 << 20 : int'(rec.commit_cycle - rec.send_cycle);
      if (delay == idle_delay) n_window_on_time++;
      if (unrel_q[i].kind == UNREL_MISS) begin
        n_miss++;
        continue;
      end
      // an eviction of the line itself between sending and lookup makes it related
      related = 0;
      if (eviction_invwb.exists(rec.line_addr))
        for (int k = 0; k < eviction_invwb[rec.line_addr].size(); k++)
        if (eviction_invwb[rec.line_addr][k] >= unrel_q[i].issue_cycle &&
            (rec.commit_cycle < 0 || eviction_invwb[rec.line_addr][k] <= rec.commit_cycle))
          related = 1;
      if (related) begin
        n_related++;
        continue;
      end
      // and it must have been the hit it was chosen as
      case (unrel_q[i].kind)
        UNREL_FWD: if (!(rec.done && rec.data_src == unrel_q[i].owner && rec.grant == GS_S))
          n_not_hit++;
        UNREL_UPGRADE: if (!(rec.done && rec.grant == GS_E)) n_not_hit++;
        UNREL_SHARE: if (!(rec.done && rec.data_src == HOME && rec.grant == GS_S)) n_not_hit++;
        default: if (!rec.done) n_not_hit++;
      endcase
      n_unrel++;
      if (unrel_q[i].evict_in_set) n_in_evict_set++;
      if (delay == idle_delay) n_unrel_on_time++;
      if (delay > worst_delay) worst_delay = delay;
    end

    accept_rate = real'(port_reqs - retries) / real'(UNREL_WINDOW);
    lookup_rate = real'(n_window_on_time) / real'(UNREL_WINDOW);
    unrel_rate = (n_unrel == 0) ? 0.0 : real'(n_unrel_on_time) / real'(n_unrel);
    evict_avg = real'(evict_open_sum) / real'(UNREL_WINDOW);
    $display(
        "MEASURE target_evict_unrelated %0.2f requests accepted and %0.2f looked up per cycle over %0d cycles (target 1); %0.2f of the %0d hits looked up %0d cycles after REQ as on an idle slice (target 1, worst %0d cycles)",
        accept_rate, lookup_rate, UNREL_WINDOW, unrel_rate, n_unrel, idle_delay, worst_delay);
    $display(
        "MEASURE target_evict_unrelated %0d misses in full sets, %0.1f evictions in flight on average (peak %0d), %0d of the hits sent to a set with an eviction in flight, %0d requests to lines being evicted left out, %0d parks",
        n_miss, evict_avg, evict_open_peak, n_in_evict_set, n_related, parks_after - parks);

    // The scene must be what it claims
    tb_check(empty_cycles == 0, $sformatf(
             "target_evict_unrelated: %0d cycles of the window carried no request", empty_cycles));
    tb_check(n_window == UNREL_WINDOW, $sformatf(
             "target_evict_unrelated: %0d requests of the stream reached the port in %0d cycles",
             n_window, UNREL_WINDOW));
    tb_check(n_not_hit == 0, $sformatf(
             "target_evict_unrelated: %0d requests chosen as hits were not served as hits",
             n_not_hit));
    tb_check(tb_top.u_mon.model.evictions_started - evictions_before >= n_miss, $sformatf(
             "target_evict_unrelated: %0d evictions for %0d misses in full sets",
             tb_top.u_mon.model.evictions_started - evictions_before, n_miss));
    tb_check(evict_avg >= 4.0, $sformatf(
             "target_evict_unrelated: only %0.1f evictions in flight on average", evict_avg));
    tb_check(n_in_evict_set * 4 >= n_unrel * 3, $sformatf(
             "target_evict_unrelated: %0d of %0d hits sent to a set with an eviction in flight",
             n_in_evict_set, n_unrel));
    tb_check(n_related * 20 <= n_unrel, $sformatf(
             "target_evict_unrelated: %0d requests met an eviction of their own line",
             n_related));

    // The target
    tb_check(accept_rate >= 1.0 && unrel_rate >= 1.0, $sformatf(
             "target_evict_unrelated missed: %0.2f accepted per cycle, %0d of %0d hits looked up without delay",
             accept_rate, n_unrel_on_time, n_unrel));
    if (accept_rate < 1.0 || unrel_rate < 1.0)
      reason = $sformatf(
          "target missed: %0.2f accepted per cycle, %0.2f of the hits looked up without delay, target 1",
          accept_rate, unrel_rate);
  endtask

  // Test settings; returns 0 for a name this module does not know
  bit owned = 0;

  function automatic bit configure(string name);
    owned = 1;
    case (name)
      "atomic_modified_add", "atomic_modified_swap", "atomic_modified_cas",
      "atomic_modified_smin", "atomic_modified_smax", "atomic_modified_umin",
      "atomic_modified_umax", "atomic_chain", "atomic_poison", "atomic_malformed",
      "io_partial_dirty", "io_read_modified", "dir_ue_forward", "dir_ue_invalidate",
      "dir_ue_pull", "dir_ue_chain", "dir_ue_hit", "poison_beats":
      knob_en_atomic = 1;
      "io_payload_flag", "io_crossed", "io_seq_slices": begin
        knob_fab_delay_max = 20;
        knob_fab_reorder = 1;
      end
      "ras_logs", "ras_counters": ;
      "target_evict_unrelated": begin
        knob_en_upgrade = 1;
        knob_en_victim = 1;
        knobs_fixed_latency(10);
        knob_fab_reorder = 0;
        knob_fab_snp_depth = 32;
        knob_fab_rsp_depth = 32;
        knob_fab_dat_depth = 63;
        knob_fab_snp_resp_delay = 60;
      end
      "poison_slot_reuse", "retry_other_slice", "retry_granted_other_slice": knob_watchdog = 5000;
      "random_mixed_bp": begin
        knob_rnd_reqs = 80;
        knob_rnd_lines = 16;
        knob_rnd_store_pct = 10;
        knob_rnd_max_out = 3;
        knob_en_upgrade = 1;
        knob_en_victim = 1;
        knob_rnd_evict_pct = 20;
        knob_en_atomic = 1;
        knob_rnd_atomic_pct = 20;
        knob_en_io = 1;
        knob_rnd_io_reqs = 60;
        knobs_backpressure();
      end
      default: owned = 0;
    endcase
    return owned;
  endfunction

  task automatic run(string name, output string reason);
    reason = "";
    case (name)
      "atomic_modified_add": t_atomic_modified(ATM_ADD, reason);
      "atomic_modified_swap": t_atomic_modified(ATM_SWAP, reason);
      "atomic_modified_cas": t_atomic_modified(ATM_CAS, reason);
      "atomic_modified_smin": t_atomic_modified(ATM_SMIN, reason);
      "atomic_modified_smax": t_atomic_modified(ATM_SMAX, reason);
      "atomic_modified_umin": t_atomic_modified(ATM_UMIN, reason);
      "atomic_modified_umax": t_atomic_modified(ATM_UMAX, reason);
      "atomic_chain": t_atomic_chain(reason);
      "atomic_poison": t_atomic_poison(reason);
      "atomic_malformed": t_atomic_malformed(reason);
      "io_payload_flag": t_io_payload_flag(reason);
      "io_crossed": t_io_crossed(reason);
      "io_seq_slices": t_io_seq_slices(reason);
      "io_partial_dirty": t_io_partial_dirty(reason);
      "io_read_modified": t_io_read_modified(reason);
      "dir_ue_forward": t_dir_ue(0, reason);
      "dir_ue_invalidate": t_dir_ue(1, reason);
      "dir_ue_pull": t_dir_ue(2, reason);
      "dir_ue_chain": t_dir_ue(3, reason);
      "dir_ue_hit": t_dir_ue(4, reason);
      "ras_logs": t_ras_logs(reason);
      "ras_counters": t_ras_counters(reason);
      "poison_beats": t_poison_beats(reason);
      "poison_slot_reuse": t_poison_slot_reuse(reason);
      "retry_other_slice": t_retry_other_slice(reason);
      "retry_granted_other_slice": t_retry_granted_other_slice(reason);
      "random_mixed_bp": tb_top.u_tests.t_random(reason);
      "target_evict_unrelated": t_target_evict_unrelated(reason);
      default: reason = $sformatf("unknown test %s", name);
    endcase
  endtask

  // Dispatch
  `WF_TB_DISPATCH(owned)

endmodule
