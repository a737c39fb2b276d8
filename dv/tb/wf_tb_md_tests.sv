// Top-level tests of the MD directory cache, its writeback and the memory metadata
`include "wf_tb_dispatch.svh"

module wf_tb_md_tests
  import wf_pkg::*;
  import wf_tb_pkg::*;
  import wf_tb_ref_model::*;
(
    input logic clk,
    input logic rst_n
);

  localparam int HOME = int'(HOME_ID);
  localparam int MD_SWEEP_CYCLES = 64;
  localparam int MD_CACHE_WAYS = 8;
  localparam int MD_CACHE_ENTRIES = 4096;
  localparam int HU_TABLE_LINES = 8;
  localparam int FILLER = 15;
  localparam logic [APB_ADDR_W-1:0] REG_CONTROL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_INJECT = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;

  // Port observations
  int ar_lines[line_addr_t];
  int ar_meta[line_addr_t];
  int aw_meta[line_addr_t];
  int aw_data[line_addr_t];
  int invwb_lines[line_addr_t];
  // forwards by line and target
  int fwd_lines[line_addr_t][int];
  longint aw_meta_total;
  longint ar_total;
  line_addr_t last_meta_line;
  longint dat_out_cycles;
  // lines whose next data write may carry an uncorrectable AWUSER, and the word it carried
  bit awuser_bad_lines[line_addr_t];
  logic [META_W-1:0] awuser_bad_seen[line_addr_t];
  // while set, a metadata-only write may carry an invalid AWUSER, kept here by line
  bit awuser_bad_meta_allowed;
  logic [META_W-1:0] awuser_bad_meta_seen[line_addr_t];

  initial begin
    awuser_bad_meta_allowed = 0;
    aw_meta_total = 0;
    ar_total = 0;
    dat_out_cycles = 0;
  end

  // Metadata word of the specification: data bit j at codeword position 3, 5, 6, 7, 9 and so
  // on (powers of two skipped), check bit i over the positions with bit i set, bit 23 even parity
  function automatic int meta_position(int j);
    int p;
    int n;
    n = -1;
    for (p = 3; p < 32; p++) begin
      if ((p & (p - 1)) == 0) continue;
      n++;
      if (n == j) return p;
    end
    return 0;
  endfunction

  function automatic logic [META_W-1:0] meta_encode(dir_state_e state, agent_vec_t vec);
    logic [META_W-1:0] word;
    logic [17:0] data;
    data = {state, vec};
    word = '0;
    word[17:0] = data;
    for (int i = 0; i < 5; i++)
    for (int j = 0; j < 18; j++) if (((meta_position(j) >> i) & 1) != 0) word[18+i] ^= data[j];
    word[23] = ^word[22:0];
    return word;
  endfunction

  // Syndrome and parity of a stored word, decoded independently of the slice
  function automatic bit meta_valid(logic [META_W-1:0] word);
    logic [4:0] syndrome;
    syndrome = '0;
    for (int i = 0; i < 5; i++) begin
      syndrome[i] = word[18+i];
      for (int j = 0; j < 18; j++) if (((meta_position(j) >> i) & 1) != 0) syndrome[i] ^= word[j];
    end
    return syndrome == '0 && ^word == 1'b0;
  endfunction

  // Even parity with a nonzero syndrome: two bits in error
  function automatic bit meta_uncorrectable(logic [META_W-1:0] word);
    logic [4:0] syndrome;
    syndrome = '0;
    for (int i = 0; i < 5; i++) begin
      syndrome[i] = word[18+i];
      for (int j = 0; j < 18; j++) if (((meta_position(j) >> i) & 1) != 0) syndrome[i] ^= word[j];
    end
    return syndrome != '0 && ^word == 1'b0;
  endfunction

  function automatic bit meta_legal(logic [META_W-1:0] word);
    dir_state_e state;
    agent_vec_t vec;
    state = dir_state_e'(word[17:16]);
    vec = word[15:0];
    case (state)
      DIR_I: return vec == '0;
      DIR_S: return vec != '0;
      DIR_E: return $onehot(vec);
      default: return 0;
    endcase
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (tb_top.home_axi_arvalid && tb_top.axi_home_arready) begin
        line_addr_t l;
        l = tb_top.home_axi_araddr[ADDR_W-1:LINE_OFS_W];
        ar_total++;
        if (tb_top.home_axi_arlen == 8'd0) begin
          if (!ar_meta.exists(l)) ar_meta[l] = 0;
          ar_meta[l]++;
        end else begin
          if (!ar_lines.exists(l)) ar_lines[l] = 0;
          ar_lines[l]++;
        end
      end
      if (tb_top.home_axi_awvalid && tb_top.axi_home_awready && tb_variant_md != 0) begin
        line_addr_t l;
        l = tb_top.home_axi_awaddr[ADDR_W-1:LINE_OFS_W];
        if (tb_top.home_axi_awlen != 8'd0 && awuser_bad_lines.exists(l)) begin
          awuser_bad_lines.delete(l);
          awuser_bad_seen[l] = tb_top.home_axi_awuser;
        end else if (tb_top.home_axi_awlen == 8'd0 && awuser_bad_meta_allowed &&
                     !meta_valid(tb_top.home_axi_awuser)) begin
          awuser_bad_meta_seen[l] = tb_top.home_axi_awuser;
        end else begin
          tb_check(meta_valid(tb_top.home_axi_awuser) && meta_legal(tb_top.home_axi_awuser),
                   $sformatf(
                   "md: AWUSER %h of the write of line %h is not a valid directory state",
                   tb_top.home_axi_awuser,
                   l
                   ));
        end
        if (tb_top.home_axi_awlen == 8'd0) begin
          if (!aw_meta.exists(l)) aw_meta[l] = 0;
          aw_meta[l]++;
          aw_meta_total++;
          last_meta_line = l;
        end else begin
          if (!aw_data.exists(l)) aw_data[l] = 0;
          aw_data[l]++;
        end
      end
      if (tb_top.home_fab_snp_valid && tb_top.home_fab_snp.opcode == SNP_INV_WB &&
          int'(tb_top.home_fab_snp.tgt) < NUM_CACHE_AGENTS) begin
        if (!invwb_lines.exists(tb_top.home_fab_snp.line_addr))
          invwb_lines[tb_top.home_fab_snp.line_addr] = 0;
        invwb_lines[tb_top.home_fab_snp.line_addr]++;
      end
      if (tb_top.home_fab_snp_valid &&
          tb_top.home_fab_snp.opcode inside {SNP_FWD_SHARED, SNP_FWD_UNIQUE, SNP_FWD_ONCE}) begin
        line_addr_t l;
        int t;
        l = tb_top.home_fab_snp.line_addr;
        t = int'(tb_top.home_fab_snp.tgt);
        if (!fwd_lines.exists(l) || !fwd_lines[l].exists(t)) fwd_lines[l][t] = 0;
        fwd_lines[l][t]++;
      end
      if (tb_top.home_fab_dat_valid) dat_out_cycles++;
    end
  end

  // COMP_ACKs and first Victims at the home, by agent, for md_victim_compack_burst
  longint burst_ack_cycle[int];
  longint burst_victim_cycle[int];

  always @(posedge clk) begin
    if (rst_n && tb_top.fab_home_rsp_valid && tb_top.fab_home_rsp.opcode == RSP_COMP_ACK)
      burst_ack_cycle[int'(tb_top.fab_home_rsp.src)] = tb_cycle;
    if (rst_n && tb_top.fab_home_req_valid &&
        tb_top.fab_home_req.opcode inside {REQ_VICTIM_CLEAN, REQ_VICTIM_DIRTY} &&
        !burst_victim_cycle.exists(
            int'(tb_top.fab_home_req.src)
        ))
      burst_victim_cycle[int'(tb_top.fab_home_req.src)] = tb_cycle;
  end

  // The line of md_early_ended_read at the AXI port: each line read with its end, data and
  // metadata, its metadata writes with their B, and the COMP_DATA its reader gets
  line_addr_t early_line;
  int early_reader = -1;
  longint early_ar_cycle[$];
  int early_ar_len[$];
  int early_ar_id[$];
  longint early_r_end[$];
  int early_r_beats[$];
  line_data_t early_r_data[$];
  logic [META_W-1:0] early_r_meta[$];
  longint early_aw_cycle[$];
  int early_aw_id[$];
  logic [META_W-1:0] early_aw_user[$];
  longint early_b_cycle[$];
  line_data_t early_comp_data;
  int early_comp_beats;

  always @(posedge clk) begin
    if (rst_n && early_reader >= 0) begin
      if (tb_top.home_axi_arvalid && tb_top.axi_home_arready &&
          tb_top.home_axi_araddr[ADDR_W-1:LINE_OFS_W] == early_line) begin
        early_ar_cycle.push_back(tb_cycle);
        early_ar_len.push_back(int'(tb_top.home_axi_arlen));
        early_ar_id.push_back(int'(tb_top.home_axi_arid));
        early_r_end.push_back(-1);
        early_r_beats.push_back(0);
        early_r_data.push_back('0);
        early_r_meta.push_back('0);
      end
      if (tb_top.axi_home_rvalid && tb_top.home_axi_rready)
        foreach (early_ar_id[i])
        if (early_ar_id[i] == int'(tb_top.axi_home_rid) && early_r_end[i] < 0) begin
          if (early_r_beats[i] < BEATS)
            early_r_data[i][early_r_beats[i]*DATA_W+:DATA_W] = tb_top.axi_home_rdata;
          early_r_beats[i]++;
          if (tb_top.axi_home_rlast) begin
            early_r_end[i]  = tb_cycle;
            early_r_meta[i] = tb_top.axi_home_ruser[META_W-1:0];
          end
        end
      if (tb_top.home_axi_awvalid && tb_top.axi_home_awready &&
          tb_top.home_axi_awaddr[ADDR_W-1:LINE_OFS_W] == early_line &&
          tb_top.home_axi_awlen == 8'd0) begin
        early_aw_cycle.push_back(tb_cycle);
        early_aw_id.push_back(int'(tb_top.home_axi_awid));
        early_aw_user.push_back(tb_top.home_axi_awuser);
        early_b_cycle.push_back(-1);
      end
      if (tb_top.axi_home_bvalid && tb_top.home_axi_bready)
        foreach (early_aw_id[i])
        if (early_aw_id[i] == int'(tb_top.axi_home_bid) && early_b_cycle[i] < 0)
          early_b_cycle[i] = tb_cycle;
      if (tb_top.home_fab_dat_valid && tb_top.home_fab_dat.opcode == DAT_COMP_DATA &&
          int'(tb_top.home_fab_dat.tgt) == early_reader) begin
        early_comp_data[int'(tb_top.home_fab_dat.beat)*DATA_W+:DATA_W] = tb_top.home_fab_dat.data;
        early_comp_beats++;
      end
    end
  end

  function automatic int line_reads(line_addr_t l);
    return ar_lines.exists(l) ? ar_lines[l] : 0;
  endfunction

  function automatic int meta_reads(line_addr_t l);
    return ar_meta.exists(l) ? ar_meta[l] : 0;
  endfunction

  function automatic int meta_writes(line_addr_t l);
    return aw_meta.exists(l) ? aw_meta[l] : 0;
  endfunction

  function automatic int data_writes(line_addr_t l);
    return aw_data.exists(l) ? aw_data[l] : 0;
  endfunction

  function automatic int invwb_of(line_addr_t l);
    return invwb_lines.exists(l) ? invwb_lines[l] : 0;
  endfunction

  function automatic int forwards_to(line_addr_t l, int agent);
    if (!fwd_lines.exists(l) || !fwd_lines[l].exists(agent)) return 0;
    return fwd_lines[l][agent];
  endfunction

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

  task automatic store_now(int agent, line_addr_t line_addr);
    push_cmd(agent, CMD_STORE, line_addr, tb_cycle);
    while (agent_cmd_q[agent].size() != 0) @(posedge clk);
  endtask

  function automatic int last_rec(int agent, line_addr_t line_addr, req_opcode_e opcode,
                                  int first);
    for (int i = req_log.size() - 1; i >= first; i--)
    if (req_log[i].agent == agent && req_log[i].line_addr == line_addr &&
        req_log[i].opcode == opcode)
      return i;
    return -1;
  endfunction

  function automatic void expect_grant(int idx, grant_state_e grant, int src, int ack_cnt,
                                       string what);
    if (idx < 0) begin
      tb_error($sformatf("%s: request not found", what));
      return;
    end
    tb_check(req_log[idx].done, $sformatf("%s: request not done", what));
    tb_top.u_tests.expect_grant(idx, grant, src, ack_cnt, what);
  endfunction

  task automatic reg_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    tb_top.u_tests.reg_read(addr, data);
  endtask

  task automatic reg_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    tb_top.u_tests.reg_write(addr, data);
  endtask

  task automatic expect_reg(logic [APB_ADDR_W-1:0] addr, logic [31:0] expected, logic [31:0] mask,
                            string what);
    tb_top.u_tests.expect_reg(addr, expected, mask, what);
  endtask

  function automatic logic [APB_ADDR_W-1:0] reg_err(int cls, int word);
    return APB_ADDR_W'(12'h100 + 16 * cls + 4 * word);
  endfunction

  task automatic expect_count(err_class_e cls, int count, string what);
    expect_reg(reg_err(int'(cls), 3), 32'(count), 32'h0000_FFFF, $sformatf(
               "%s %s ERR_COUNT", what, cls.name()));
  endtask

  task automatic err_count(err_class_e cls, output int count);
    logic [31:0] data;
    reg_read(reg_err(int'(cls), 3), data);
    count = int'(data[15:0]);
  endtask

  // A logged error of a class whose agent field may be the requester or the home
  task automatic expect_logged(err_class_e cls, line_addr_t lines[$], string what);
    logic [31:0] info;
    logic [31:0] low;
    bit found;
    reg_read(reg_err(int'(cls), 2), info);
    reg_read(reg_err(int'(cls), 0), low);
    tb_check(info[31], $sformatf("%s: %s not logged", what, cls.name()));
    found = 0;
    foreach (lines[i]) if (low == {lines[i][25:0], 6'd0}) found = 1;
    tb_check(found, $sformatf("%s: %s logged address %h, not one of the expected lines", what,
                              cls.name(), low));
  endtask

  // Every caching agent got one INV_WB for the line since prior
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

  // The grant a read gets from the holders in the agent mirrors, as the decision table gives it
  function automatic void expected_read(int agent, req_opcode_e opcode, line_addr_t l,
                                        output grant_state_e grant, output int src,
                                        output int acks);
    int sharers;
    grant = GS_E;
    src = HOME;
    acks = 0;
    sharers = 0;
    for (int a = 0; a < NUM_CACHE_AGENTS; a++) begin
      if (a == agent) continue;
      case (copy_of(a, l))
        GS_E, GS_M: begin
          src = a;
          grant = (opcode == REQ_READ_SHARED) ? GS_S : copy_of(a, l);
        end
        GS_S: sharers++;
        default: ;
      endcase
    end
    if (src == HOME && sharers > 0) begin
      grant = (opcode == REQ_READ_SHARED) ? GS_S : GS_E;
      acks  = (opcode == REQ_READ_SHARED) ? 0 : sharers;
    end
  endfunction

  // Install fresh lines of l's set until l's dirty entry has been written back
  task automatic evict_line(line_addr_t l, ref int next_k, input int limit = 40);
    int idx;
    int prior;
    int tries;
    prior = meta_writes(l);
    tries  = 0;
    while (meta_writes(l) == prior && tries < limit) begin
      do_req(FILLER, REQ_READ_SHARED, make_md_line(md_set_of_line(l), next_k), idx);
      next_k++;
      tries++;
      wait_cycles(4);
    end
    tb_check(meta_writes(l) > prior, $sformatf(
             "line %h was not written back after %0d misses in its set", l, tries));
  endtask

  task automatic allow_unknown(line_addr_t l);
    wf_ref_line rl;
    rl = tb_top.u_mon.model.line_of(l);
    rl.axi_error = 1'b1;
  endtask

  // Lines held in agents while their dirty directory-cache entries are written back, then served
  // from the metadata: forwards, invalidations and memory data
  task automatic t_writeback_held(output string reason);
    int idx;
    int set;
    int a;
    int d;
    int e;
    int lines_per_set;
    int written_before;
    grant_state_e grant;
    int src;
    int acks;
    line_addr_t l;
    reason = "";
    lines_per_set = 20;
    written_before = int'(aw_meta_total);
    for (int s = 0; s < 3; s++) begin
      set = 40 + s * 130;
      for (int i = 0; i < lines_per_set; i++) begin
        l = make_md_line(set, i);
        a = (i * 3 + s) % NUM_CACHE_AGENTS;
        case (i % 5)
          0: begin
            do_req(a, REQ_READ_UNIQUE, l, idx);
            store_now(a, l);
          end
          1: do_req(a, REQ_READ_SHARED, l, idx);
          2: begin
            do_req(a, REQ_READ_SHARED, l, idx);
            do_req((a + 1) % 16, REQ_READ_SHARED, l, idx);
            do_req((a + 2) % 16, REQ_READ_SHARED, l, idx);
          end
          3: begin
            do_req(a, REQ_READ_UNIQUE, l, idx);
            do_req((a + 1) % 16, REQ_READ_SHARED, l, idx);
          end
          default: begin
            do_req(a, REQ_READ_UNIQUE, l, idx);
            store_now(a, l);
            do_req((a + 1) % 16, REQ_READ_UNIQUE, l, idx);
            store_now((a + 1) % 16, l);
          end
        endcase
      end
    end
    wait_idle();
    tb_check(int'(aw_meta_total) - written_before >= 3 * (lines_per_set - MD_CACHE_WAYS), $sformatf(
             "writeback: %0d metadata writes for %0d lines over 3 sets of %0d ways",
             int'(aw_meta_total) - written_before,
             3 * lines_per_set,
             MD_CACHE_WAYS
             ));

    // a new owner per line, then a reader, each against the state the metadata kept
    for (int pass = 0; pass < 2; pass++) begin
      for (int s = 0; s < 3; s++) begin
        set = 40 + s * 130;
        for (int i = 0; i < lines_per_set; i++) begin
          req_opcode_e opcode;
          l = make_md_line(set, i);
          a = (i * 3 + s) % NUM_CACHE_AGENTS;
          d = (a + 5 + pass * 4) % NUM_CACHE_AGENTS;
          opcode = (pass == 0) ? REQ_READ_UNIQUE : REQ_READ_SHARED;
          expected_read(d, opcode, l, grant, src, acks);
          do_req(d, opcode, l, idx);
          expect_grant(idx, grant, src, acks, $sformatf("written-back line %0d of set %0d", i, set));
        end
      end
      wait_idle();
    end
    $display("md_writeback_held: %0d metadata writes", int'(aw_meta_total) - written_before);
  endtask

  // A request for a line whose dirty entry is being written back (the MD counterpart of a
  // request meeting an eviction). The memory answers slowly, so the write waits long for its B.
  task automatic t_writeback_race(output string reason);
    int idx;
    int set;
    int next_k;
    int first;
    int written;
    int requester;
    int owner;
    int sharer;
    int kind;
    int offset;
    grant_state_e grant;
    int src;
    int acks;
    line_addr_t l;
    line_addr_t w;
    line_addr_t fill;
    reason = "";
    for (int round = 0; round < 16; round++) begin
      set = 200 + round;
      // eight dirty entries: Modified, Exclusive and Shared lines of several agents
      for (int k = 0; k < MD_CACHE_WAYS; k++) begin
        l = make_md_line(set, k);
        owner = 1 + k % 6;
        case (k % 4)
          0: begin
            do_req(owner, REQ_READ_UNIQUE, l, idx);
            store_now(owner, l);
          end
          1: do_req(owner, REQ_READ_SHARED, l, idx);
          default: begin
            do_req(owner, REQ_READ_SHARED, l, idx);
            do_req(owner + 6, REQ_READ_SHARED, l, idx);
          end
        endcase
      end
      wait_idle();
      next_k = 100;

      if (round < 10) begin
        // the miss evicts some line W; a request for W follows its writeback within a few cycles
        written = int'(aw_meta_total);
        first = req_log.size();
        fill = make_md_line(set, next_k);
        push_req(FILLER, REQ_READ_SHARED, fill, tb_cycle);
        while (int'(aw_meta_total) == written && req_log.size() == first) @(posedge clk);
        while (int'(aw_meta_total) == written && !req_log[first].done) @(posedge clk);
        for (int c = 0; c < 50 && int'(aw_meta_total) == written; c++) @(posedge clk);
        if (int'(aw_meta_total) == written) begin
          tb_error($sformatf("writeback race: the miss in full set %0d wrote nothing back", set));
          wait_idle();
          continue;
        end
        w = last_meta_line;
        wait_cycles(round % 4);
        owner = -1;
        sharer = -1;
        for (int a = 0; a < NUM_CACHE_AGENTS; a++) begin
          if (copy_of(a, w) inside {GS_E, GS_M}) owner = a;
          if (copy_of(a, w) == GS_S) sharer = a;
        end
        requester = 13;
        kind = round % 3;
        if (kind == 2 && owner >= 0) begin
          first = req_log.size();
          push_cmd(owner, CMD_EVICT, w, tb_cycle);
          wait_idle();
          tb_check(copy_of(owner, w) == GS_I, "writeback race: Victim of the owner left a copy");
        end else if (kind == 2 && sharer >= 0) begin
          first = req_log.size();
          push_req(sharer, REQ_UPGRADE, w, tb_cycle);
          wait_idle();
          idx = last_rec(sharer, w, REQ_UPGRADE, first);
          expect_grant(idx, GS_E, HOME, 1, "Upgrade during the writeback of its line");
        end else begin
          req_opcode_e opcode;
          opcode = (kind == 0) ? REQ_READ_SHARED : REQ_READ_UNIQUE;
          expected_read(requester, opcode, w, grant, src, acks);
          do_req(requester, opcode, w, idx);
          expect_grant(idx, grant, src, acks, "read during the writeback of its line");
        end
      end else begin
        // blind: the request for a resident line reaches the home around the miss
        offset = int'($urandom_range(8)) - 3;
        w = make_md_line(set, $urandom_range(MD_CACHE_WAYS - 1));
        fill = make_md_line(set, next_k);
        first = req_log.size();
        push_req(FILLER, REQ_READ_SHARED, fill, tb_cycle + ((offset < 0) ? -offset : 0));
        push_req(14, (round % 2 == 0) ? REQ_READ_SHARED : REQ_READ_UNIQUE, w,
                 tb_cycle + ((offset > 0) ? offset : 0));
        wait_idle();
      end
      wait_idle();
    end
    tb_top.wait_axi_quiet();
  endtask

  // Victims of lines whose entries were written back: owner dirty and clean, sharer, stale
  task automatic t_victim_miss(output string reason);
    int idx;
    int first;
    int next_k;
    int vic;
    line_addr_t l;
    reason = "";
    next_k = 100;
    for (int round = 0; round < 8; round++) begin
      l = make_md_line(330 + round, 0);
      first = req_log.size();
      case (round % 4)
        0: begin
          do_req(1, REQ_READ_UNIQUE, l, idx);
          store_now(1, l);
        end
        1: do_req(1, REQ_READ_SHARED, l, idx);
        2: begin
          do_req(1, REQ_READ_SHARED, l, idx);
          do_req(2, REQ_READ_SHARED, l, idx);
        end
        default: begin
          do_req(1, REQ_READ_SHARED, l, idx);
          do_req(2, REQ_READ_SHARED, l, idx);
          do_req(3, REQ_READ_SHARED, l, idx);
        end
      endcase
      evict_line(l, next_k);
      wait_idle();
      if (round >= 4) tb_top.wait_axi_quiet();
      first = req_log.size();
      push_cmd(1, CMD_EVICT, l, tb_cycle);
      wait_idle();
      vic = -1;
      for (int i = req_log.size() - 1; i >= first; i--)
      if (req_log[i].opcode inside {REQ_VICTIM_CLEAN, REQ_VICTIM_DIRTY}) vic = i;
      tb_check(vic >= 0 && req_log[vic].done, "Victim after a writeback: not answered");
      tb_check(copy_of(1, l) == GS_I, "Victim after a writeback: copy kept");
      // the line is where the home thinks it is
      do_req(6, REQ_READ_UNIQUE, l, idx);
      expect_grant(idx, GS_E, HOME, (round % 4 < 2) ? 0 : round % 4 - 1, "ReadUnique after the Victim");
    end
  endtask

  // Every way of a set busy: the next miss in the set waits, one elsewhere does not
  task automatic t_park_all_busy(output string reason);
    int idx;
    int set;
    int first;
    int miss;
    int other;
    longint first_done;
    line_addr_t l;
    reason = "";
    for (int round = 0; round < 3; round++) begin
      set = 300 + round;
      for (int k = 0; k < MD_CACHE_WAYS; k++) do_req(k, REQ_READ_UNIQUE, make_md_line(set, k), idx);
      wait_idle();
      // each way gets a ReadShared whose CompAck the fabric holds
      first = req_log.size();
      for (int k = 0; k < MD_CACHE_WAYS; k++) begin
        fab_hold_next[8+k][CH_RSP] += 300 + 20 * k;
        push_req(8 + k, REQ_READ_SHARED, make_md_line(set, k), tb_cycle);
      end
      wait_cycles(120);
      l = make_md_line(set, 50);
      push_req(FILLER, (round == 1) ? REQ_READ_UNIQUE : REQ_READ_SHARED, l, tb_cycle);
      push_req(14, REQ_READ_SHARED, make_md_line(set + 64, 50), tb_cycle);
      wait_idle();
      miss = last_rec(FILLER, l, (round == 1) ? REQ_READ_UNIQUE : REQ_READ_SHARED, first);
      other = last_rec(14, make_md_line(set + 64, 50), REQ_READ_SHARED, first);
      // a way frees when its CompAck reaches the home, at least the hold after the grant
      first_done = -1;
      for (int i = first; i < first + MD_CACHE_WAYS; i++)
      if (first_done < 0 || req_log[i].complete_cycle + 295 < first_done)
        first_done = req_log[i].complete_cycle + 295;
      expect_grant(miss, GS_E, HOME, 0, "miss in a set of busy ways");
      if (miss >= 0 && other >= 0) begin
        tb_check(req_log[miss].commit_cycle > first_done, $sformatf(
                 "miss in a set of busy ways committed at %0d, before the first way freed at %0d",
                 req_log[miss].commit_cycle,
                 first_done
                 ));
        tb_check(req_log[other].complete_cycle < first_done, $sformatf(
                 "miss in another set completed at %0d, behind the busy set (first way free at %0d)",
                 req_log[other].complete_cycle,
                 first_done
                 ));
      end
    end
  endtask

  // Streaming misses read each line once, with metadata from the same read
  task automatic t_stream_one_read(output string reason);
    int idx;
    int lines;
    int checked;
    int skipped;
    int first;
    int written_before;
    line_addr_t l;
    line_addr_t stream[$];
    int meta_before[$];
    int reads_before[$];
    reason = "";
    lines = 1280;
    written_before = int'(aw_meta_total);
    // the first half in waves of 32 lines, so the 64 read slots never run out, the rest at once
    for (int j = 0; j < lines; j++) begin
      l = make_md_line(j % 128, 200 + j / 128);
      stream.push_back(l);
      push_req(j % NUM_CACHE_AGENTS, (j % 3 == 0) ? REQ_READ_UNIQUE : REQ_READ_SHARED, l,
               tb_cycle);
      if (j < lines / 2 && j % 32 == 31) wait_idle();
    end
    wait_idle();
    tb_top.wait_axi_quiet();
    foreach (stream[j]) begin
      tb_check(line_reads(stream[j]) == 1 && meta_reads(stream[j]) == 0, $sformatf(
               "stream %s: line %h read %0d times and its metadata alone %0d times, expected one line read",
               (j < lines / 2) ? "in waves of 32" : "of 640 lines at once",
               stream[j],
               line_reads(stream[j]),
               meta_reads(stream[j])));
    end
    tb_check(int'(aw_meta_total) - written_before >= 128 * 2, $sformatf(
             "stream: %0d metadata writes for 10 lines in each of 128 sets",
             int'(aw_meta_total) - written_before));

    // again by other agents: lines whose state now comes from metadata, forwarded or shared
    first = req_log.size();
    foreach (stream[j]) begin
      meta_before.push_back(meta_writes(stream[j]));
      reads_before.push_back(line_reads(stream[j]));
      push_req((j + 7) % NUM_CACHE_AGENTS, REQ_READ_SHARED, stream[j], tb_cycle);
      if (j < lines / 2 && j % 32 == 31) wait_idle();
    end
    wait_idle();
    tb_top.wait_axi_quiet();
    checked = 0;
    skipped = 0;
    foreach (stream[j]) begin
      // a writeback of the line created while its read was out makes the data unusable, and the
      // specification then reads again
      if (meta_writes(stream[j]) != meta_before[j]) begin
        skipped++;
        continue;
      end
      checked++;
      // every line of the first pass was granted E or taken with ReadUnique, so a hit may forward
      // to its owner and cancel the queued speculative read before it reaches AR
      tb_check(line_reads(stream[j]) - reads_before[j] <= 1 && meta_reads(stream[j]) == 0,
               $sformatf(
               "stream, second pass %s: line %h read %0d times and its metadata alone %0d times",
               (j < lines / 2) ? "in waves of 32" : "at once",
               stream[j],
               line_reads(stream[j]) - reads_before[j],
               meta_reads(stream[j])));
    end
    $display("md_stream_one_read: %0d lines, second pass %0d checked, %0d written back meanwhile",
             lines, checked, skipped);
    tb_check(checked >= lines / 2, "stream: too few lines of the second pass could be checked");
  endtask

  // Read errors on reads that supply the state: the line read with a miss, the metadata-only read
  // of an Upgrade and of a Victim. Holders are unknown, so all 16 caching agents are asked.
  task automatic t_meta_read_error(output string reason);
    int idx;
    int first;
    int next_k;
    int prior;
    line_addr_t a;
    line_addr_t b;
    line_addr_t c;
    line_addr_t logged[$];
    reason = "";
    next_k = 100;
    a = make_md_line(20, 0);
    b = make_md_line(21, 0);
    c = make_md_line(22, 0);

    // A Modified in agent 1, written back: the reader's own read fails
    do_req(1, REQ_READ_UNIQUE, a, idx);
    store_now(1, a);
    evict_line(a, next_k);
    wait_idle();
    tb_top.wait_axi_quiet();
    tb_top.u_mem.rerr_lines[a] = 1;
    prior = invwb_of(a);
    fab_hold_next[15][CH_RSP] += 150;
    do_req(2, REQ_READ_SHARED, a, idx);
    expect_broadcast(a, prior, "read error on a miss");
    expect_grant(idx, GS_E, HOME, 0, "read error on a miss");
    tb_check(copy_of(1, a) == GS_I, "read error on a miss: the old owner kept its copy");
    tb_check(!req_log[idx].poison, "read error on a miss: data poisoned after the second read");

    // B shared by 3 and 4: the Upgrade's metadata read fails, so it is answered as on I
    do_req(3, REQ_READ_SHARED, b, idx);
    do_req(4, REQ_READ_SHARED, b, idx);
    evict_line(b, next_k);
    wait_idle();
    tb_top.wait_axi_quiet();
    tb_top.u_mem.rerr_lines[b] = 1;
    prior = invwb_of(b);
    first = req_log.size();
    push_req(3, REQ_UPGRADE, b, tb_cycle);
    wait_idle();
    expect_broadcast(b, prior, "read error on an Upgrade's metadata");
    tb_check(meta_reads(b) >= 1, "Upgrade after a writeback: no metadata-only read");
    idx = last_rec(3, b, REQ_UPGRADE, first);
    expect_grant(idx, GS_I, HOME, 0, "Upgrade whose metadata read failed");
    idx = last_rec(3, b, REQ_READ_UNIQUE, first);
    expect_grant(idx, GS_E, HOME, 0, "ReadUnique after the failed Upgrade");

    // C Exclusive in agent 5: its Victim's metadata read fails, so the Victim is stale
    do_req(5, REQ_READ_SHARED, c, idx);
    evict_line(c, next_k);
    wait_idle();
    tb_top.wait_axi_quiet();
    tb_top.u_mem.rerr_lines[c] = 1;
    prior = invwb_of(c);
    first = req_log.size();
    push_cmd(5, CMD_EVICT, c, tb_cycle);
    wait_idle();
    expect_broadcast(c, prior, "read error on a Victim's metadata");
    tb_check(copy_of(5, c) == GS_I, "Victim whose metadata read failed: copy kept");
    do_req(6, REQ_READ_UNIQUE, c, idx);
    expect_grant(idx, GS_E, HOME, 0, "ReadUnique after the stale Victim");

    wait_cycles(10);
    logged.push_back(a);
    expect_logged(ERR_AXI_RD, logged, "metadata read errors");
    expect_logged(ERR_META, logged, "metadata read errors");
    expect_count(ERR_AXI_RD, 3, "metadata read errors");
    expect_count(ERR_META, 3, "metadata read errors");
    expect_count(ERR_DIR_UE, 0, "metadata read errors");
  endtask

  // Metadata with one bit flipped is corrected, with two it is uncorrectable
  task automatic t_meta_ecc(output string reason);
    int idx;
    int first;
    int next_k;
    int prior;
    line_addr_t a;
    line_addr_t b;
    line_addr_t d;
    line_addr_t logged[$];
    int extra;
    reason = "";
    next_k = 100;
    a = make_md_line(30, 0);
    b = make_md_line(31, 0);
    d = make_md_line(32, 0);

    // A Modified in agent 1; its written-back metadata loses two bits
    do_req(1, REQ_READ_UNIQUE, a, idx);
    store_now(1, a);
    evict_line(a, next_k);
    wait_idle();
    tb_top.wait_axi_quiet();
    tb_check(meta_store.exists(a) && meta_store[a] == meta_encode(DIR_E, 16'h0002), $sformatf(
             "line %h Modified in agent 1 was written back with metadata %h, expected %h",
             a,
             meta_store.exists(a) ? meta_store[a] : '0,
             meta_encode(DIR_E, 16'h0002)
             ));
    meta_store[a] ^= 24'h000011;
    allow_unknown(a);
    prior = invwb_of(a);
    do_req(2, REQ_READ_SHARED, a, idx);
    expect_broadcast(a, prior, "uncorrectable metadata");
    expect_grant(idx, GS_E, HOME, 0, "uncorrectable metadata");

    // B Exclusive in agent 3; one bit of its owner vector flips and is corrected
    do_req(3, REQ_READ_UNIQUE, b, idx);
    evict_line(b, next_k);
    wait_idle();
    tb_top.wait_axi_quiet();
    meta_store[b] ^= 24'h000010;
    prior = invwb_of(b);
    do_req(4, REQ_READ_SHARED, b, idx);
    expect_no_broadcast(b, prior, "corrected metadata");
    expect_grant(idx, GS_S, 3, 0, "corrected metadata");
    wait_cycles(10);
    tb_top.u_tests.expect_err_log(ERR_DIR_CE, b, 4, 1, 0, "corrected metadata");

    // D shared by 6 and 7; the Upgrade's metadata-only read finds two bits flipped
    do_req(6, REQ_READ_SHARED, d, idx);
    do_req(7, REQ_READ_SHARED, d, idx);
    evict_line(d, next_k);
    wait_idle();
    tb_top.wait_axi_quiet();
    // the reissued ReadUnique may find the bad word again, since the failed Upgrade leaves the
    // line as it found it
    meta_store[d] ^= 24'h030000;
    tb_top.u_mon.model.md_unknown_any = 1'b1;
    prior = invwb_of(d);
    first = req_log.size();
    push_req(6, REQ_UPGRADE, d, tb_cycle);
    wait_idle();
    tb_top.u_mon.model.md_unknown_any = 1'b0;
    extra = (invwb_of(d) - prior) / NUM_CACHE_AGENTS - 1;
    tb_check((invwb_of(d) - prior) % NUM_CACHE_AGENTS == 0 && extra >= 0 && extra <= 1, $sformatf(
             "uncorrectable metadata of an Upgrade: %0d INV_WB, expected 16 for the Upgrade and 16 more at most for its ReadUnique",
             invwb_of(
                 d
             ) - prior));
    idx = last_rec(6, d, REQ_UPGRADE, first);
    expect_grant(idx, GS_I, HOME, 0, "Upgrade with uncorrectable metadata");

    wait_cycles(10);
    logged.push_back(a);
    expect_logged(ERR_META, logged, "uncorrectable metadata");
    expect_count(ERR_META, 2 + extra, "metadata errors");
    expect_count(ERR_DIR_CE, 1, "metadata errors");
    expect_count(ERR_AXI_RD, 0, "metadata errors");
  endtask

  // Metadata writebacks with error responses: one failure is retried, two put the line in the
  // holders-unknown table, and a ninth such line sets the sticky overflow
  task automatic t_meta_write_error(output string reason);
    int idx;
    int next_k;
    int prior;
    int tries;
    bit all_written;
    line_addr_t r0;
    line_addr_t f;
    line_addr_t h[$];
    line_addr_t logged[$];
    reason = "";
    next_k = 100;

    // one failure: the retry succeeds and the state is kept
    r0 = make_md_line(40, 0);
    do_req(1, REQ_READ_UNIQUE, r0, idx);
    store_now(1, r0);
    tb_top.u_mem.berr_lines[r0] = 1;
    evict_line(r0, next_k);
    wait_idle();
    tb_top.wait_axi_quiet();
    tb_check(meta_writes(r0) == 2, $sformatf(
             "metadata write failing once: %0d metadata writes, expected the write and one retry",
             meta_writes(r0)));
    prior = invwb_of(r0);
    do_req(2, REQ_READ_SHARED, r0, idx);
    expect_no_broadcast(r0, prior, "line whose retried writeback succeeded");
    expect_grant(idx, GS_S, 1, 0, "line whose retried writeback succeeded");
    wait_cycles(10);
    expect_count(ERR_AXI_WR, 1, "metadata write failing once");
    expect_count(ERR_META, 0, "metadata write failing once");

    // eight lines whose writebacks fail twice fill the table
    for (int i = 0; i < HU_TABLE_LINES + 2; i++) begin
      h.push_back(make_md_line(41, i));
      tb_top.u_mem.berr_lines[h[i]] = 1;
      tb_top.u_mem.berr_repeat[h[i]] = 1;
    end
    for (int i = 0; i < HU_TABLE_LINES; i++) begin
      do_req(1 + i, REQ_READ_UNIQUE, h[i], idx);
      store_now(1 + i, h[i]);
    end
    tries = 0;
    all_written = 0;
    while (!all_written && tries < 48) begin
      do_req(FILLER, REQ_READ_SHARED, make_md_line(41, next_k), idx);
      next_k++;
      tries++;
      wait_cycles(4);
      all_written = 1;
      for (int i = 0; i < HU_TABLE_LINES; i++) if (meta_writes(h[i]) == 0) all_written = 0;
    end
    wait_idle();
    tb_top.wait_axi_quiet();
    for (int i = 0; i < HU_TABLE_LINES; i++)
      tb_check(meta_writes(h[i]) == 2, $sformatf(
               "metadata write failing twice: line %h written %0d times, expected twice",
               h[i],
               meta_writes(
                   h[i]
               )));
    wait_cycles(10);
    for (int i = 0; i < HU_TABLE_LINES; i++) logged.push_back(h[i]);
    expect_logged(ERR_META, logged, "table filled");
    expect_count(ERR_META, HU_TABLE_LINES, "table filled");
    expect_count(ERR_AXI_WR, 1 + 2 * HU_TABLE_LINES, "table filled");

    // a full table: other misses decide from metadata, a line of the table broadcasts
    f = make_md_line(60, 0);
    prior = invwb_of(f);
    do_req(9, REQ_READ_SHARED, f, idx);
    expect_no_broadcast(f, prior, "miss with the table full");
    expect_grant(idx, GS_E, HOME, 0, "miss with the table full");
    prior = invwb_of(h[0]);
    do_req(12, REQ_READ_SHARED, h[0], idx);
    expect_broadcast(h[0], prior, "line in the holders-unknown table");
    expect_grant(idx, GS_E, HOME, 0, "line in the holders-unknown table");
    tb_check(copy_of(1, h[0]) == GS_I, "line in the holders-unknown table: old owner kept it");

    // two more: one takes the freed place, the other overflows
    tb_top.u_mon.model.md_unknown_any = 1'b1;
    for (int i = HU_TABLE_LINES; i < HU_TABLE_LINES + 2; i++) begin
      do_req(i + 2, REQ_READ_UNIQUE, h[i], idx);
      store_now(i + 2, h[i]);
    end
    tries = 0;
    all_written = 0;
    while (!all_written && tries < 48) begin
      do_req(FILLER, REQ_READ_SHARED, make_md_line(41, next_k), idx);
      next_k++;
      tries++;
      wait_cycles(4);
      all_written = meta_writes(h[HU_TABLE_LINES]) != 0 && meta_writes(h[HU_TABLE_LINES+1]) != 0;
    end
    wait_idle();
    tb_top.wait_axi_quiet();
    wait_cycles(10);
    expect_count(ERR_META, HU_TABLE_LINES + 3, "table overflow");
    expect_count(ERR_AXI_WR, 1 + 2 * (HU_TABLE_LINES + 2), "table overflow");

    // from now on every directory-cache miss broadcasts, and a hit does not
    for (int i = 0; i < 3; i++) begin
      f = make_md_line(61 + i, 0);
      prior = invwb_of(f);
      do_req(13, REQ_READ_UNIQUE, f, idx);
      expect_broadcast(f, prior, "miss after the table overflowed");
      expect_grant(idx, GS_E, HOME, 0, "miss after the table overflowed");
      prior = invwb_of(f);
      do_req(14, REQ_READ_SHARED, f, idx);
      expect_no_broadcast(f, prior, "hit after the table overflowed");
      expect_grant(idx, GS_S, 13, 0, "hit after the table overflowed");
    end
    prior = invwb_of(h[1]);
    do_req(11, REQ_READ_SHARED, h[1], idx);
    expect_broadcast(h[1], prior, "line of the table after the overflow");

    // reset clears the flag
    wait_idle();
    tb_top.wait_axi_quiet();
    tb_top.apply_reset(8);
    tb_top.u_tests.wait_ready(reason);
    if (reason != "") return;
    f = make_md_line(70, 0);
    prior = invwb_of(f);
    do_req(3, REQ_READ_SHARED, f, idx);
    expect_no_broadcast(f, prior, "miss after reset");
    expect_grant(idx, GS_E, HOME, 0, "miss after reset");
    expect_count(ERR_META, 0, "after reset");
  endtask

  // A data write that leaves its line in I (kind victim, atomic or io_write) gets an error
  // response, once and then twice, while the memory keeps the line's older metadata E(1). Once,
  // the write is sent again as a metadata-only write and memory holds the reference model's I.
  // Twice, it is not sent a third time, the line is logged as ERR_META and its next miss
  // broadcasts. The line's next reader is granted E from memory with the last written data.
  task automatic t_bresp_sole_write(string kind, output string reason);
    int idx;
    int first;
    int next_k;
    int word;
    int prior;
    int data_before;
    int meta_before;
    int wr_err_before;
    int meta_err_before;
    int wr_err_after;
    int meta_err_after;
    string what;
    line_addr_t l;
    line_addr_t logged[$];
    logic [63:0] stored;
    logic [META_W-1:0] old_meta;
    dir_state_e state;
    agent_vec_t vec;
    reason = "";
    next_k = 100;
    for (int fails = 1; fails <= 2; fails++) begin
      what = $sformatf("%s with %0d error responses", kind, fails);
      l = make_md_line(500 + fails, 0);

      // agent 1 holds the line Modified, and its directory-cache entry is written back
      stored = 64'h0BAD_F00D_0000_0000 + 64'(fails);
      do_req(1, REQ_READ_UNIQUE, l, idx);
      tb_top.u_tests.u_ext.store_word(1, l, stored, word);
      evict_line(l, next_k);
      wait_idle();
      tb_top.wait_axi_quiet();
      tb_top.u_mon.model.dir_of(l, state, vec);
      old_meta = meta_encode(state, vec);
      tb_check(state == DIR_E && vec == agent_vec_t'(1) << 1 && meta_store.exists(l) &&
               meta_store[l] == old_meta, $sformatf(
               "%s: memory metadata of line %h is %h before the write, expected E(1) %h", what,
               l, meta_store.exists(l) ? meta_store[l] : '0, old_meta));

      tb_top.u_mem.berr_lines[l] = 1;
      tb_top.u_mem.berr_repeat[l] = fails - 1;
      tb_top.u_mem.berr_keep_meta[l] = 1;
      data_before = data_writes(l);
      meta_before = meta_writes(l);
      err_count(ERR_AXI_WR, wr_err_before);
      err_count(ERR_META, meta_err_before);

      first = req_log.size();
      case (kind)
        "victim": begin
          push_cmd(1, CMD_EVICT, l, tb_cycle);
          wait_idle();
          idx = last_rec(1, l, REQ_VICTIM_DIRTY, first);
          tb_check(idx >= 0 && req_log[idx].done, $sformatf("%s: dirty Victim not answered", what));
        end
        "atomic": begin
          tb_top.u_tests.u_ext.do_atomic(2, l, ATM_ADD, word, 64'h1, '0, idx);
          tb_check(req_log[idx].have_old && req_log[idx].expected_old == stored &&
                   !req_log[idx].poison, $sformatf(
                   "%s: old word %h poison %0d, stored %h", what, req_log[idx].expected_old,
                   req_log[idx].poison, stored));
        end
        default: begin
          tb_top.u_tests.u_ext.io_req(IO_AGENT_BASE, REQ_IO_WRITE, l,
                                      tb_top.u_tests.u_ext.random_line(), '1, '0, idx);
        end
      endcase
      wait_idle();
      tb_top.wait_axi_quiet();
      wait_cycles(10);
      tb_check(copy_of(1, l) == GS_I, $sformatf("%s: agent 1 kept a copy", what));

      // exactly one more send, without data
      tb_check(data_writes(l) - data_before == 1 && meta_writes(l) - meta_before == 1, $sformatf(
               "%s: %0d data writes and %0d metadata-only writes of line %h, expected one of each",
               what, data_writes(l) - data_before, meta_writes(l) - meta_before, l));
      err_count(ERR_AXI_WR, wr_err_after);
      err_count(ERR_META, meta_err_after);
      tb_check(wr_err_after - wr_err_before == fails, $sformatf(
               "%s: %0d ERR_AXI_WR logged", what, wr_err_after - wr_err_before));
      tb_check(meta_err_after - meta_err_before == fails - 1, $sformatf(
               "%s: %0d ERR_META logged", what, meta_err_after - meta_err_before));
      tb_top.u_mon.model.dir_of(l, state, vec);
      tb_check(state == DIR_I, $sformatf("%s: the reference model holds %s", what, state.name()));
      if (fails == 1) begin
        tb_check(meta_store[l] == meta_encode(state, vec), $sformatf(
                 "%s: memory metadata %h, the reference model's state is %h", what, meta_store[l],
                 meta_encode(state, vec)));
      end else begin
        tb_check(meta_store[l] == old_meta, $sformatf(
                 "%s: memory metadata %h, expected the older %h kept", what, meta_store[l],
                 old_meta));
        logged.delete();
        logged.push_back(l);
        expect_logged(ERR_META, logged, what);
      end

      // the line's next reader
      prior = invwb_of(l);
      do_req(3, REQ_READ_SHARED, l, idx);
      if (fails == 1) expect_no_broadcast(l, prior, what);
      else expect_broadcast(l, prior, what);
      expect_grant(idx, GS_E, HOME, 0, what);
      tb_check(agent_data[3].exists(l) && agent_data[3][l] == golden_read(l), $sformatf(
               "%s: reader holds %h, last written %h", what,
               agent_data[3].exists(l) ? agent_data[3][l] : '0, golden_read(l)));
      wait_idle();
      tb_top.wait_axi_quiet();
      tb_top.u_mem.berr_keep_meta.delete(l);
    end
  endtask

  // A line in the holders-unknown table meets a lookup that takes no way (kind io_read, victim or
  // upgrade). Memory still holds the older E(1) and agent 1 no longer holds the line. The lookup
  // broadcasts and leaves the line in I, which memory must then hold, so that agent 2's
  // ReadShared is granted E from memory and nothing is forwarded to agent 1. A Victim or an
  // Upgrade needs a holder, so in those two cases agents 3 and 4 share the line and the table
  // entry comes from the failed writeback of that shared entry rather than from agent 1's Victim.
  task automatic t_hu_no_way(string kind, output string reason);
    localparam int REISSUE_HOLD = 4000;
    int idx;
    int first;
    int next_k;
    int word;
    int prior;
    int fwd_before;
    int data_before;
    int meta_before;
    int wr_err_before;
    int meta_err_before;
    int wr_err_after;
    int meta_err_after;
    int meta_err_end;
    int reissue;
    longint written_back;
    bit shared;
    string what;
    line_addr_t l;
    line_addr_t logged[$];
    logic [META_W-1:0] old_meta;
    dir_state_e state;
    agent_vec_t vec;
    reason = "";
    next_k = 100;
    shared = kind != "io_read";
    what = $sformatf("holders-unknown line looked up by %s", kind);
    l = make_md_line(450, 0);

    // agent 1 owns the line, its entry is written back as E(1)
    do_req(1, REQ_READ_UNIQUE, l, idx);
    if (!shared) tb_top.u_tests.u_ext.store_word(1, l, 64'h0DD_BA11_5EED_0001, word);
    evict_line(l, next_k);
    wait_idle();
    tb_top.wait_axi_quiet();
    old_meta = meta_encode(DIR_E, agent_vec_t'(1) << 1);
    tb_check(meta_store.exists(l) && meta_store[l] == old_meta, $sformatf(
             "%s: memory metadata of line %h is %h, expected E(1) %h", what, l,
             meta_store.exists(l) ? meta_store[l] : '0, old_meta));

    // agents 3 and 4 join agent 1's clean copy, which leaves memory at E(1)
    if (shared) begin
      do_req(3, REQ_READ_SHARED, l, idx);
      expect_grant(idx, GS_S, 1, 0, {what, ": first sharer"});
      do_req(4, REQ_READ_SHARED, l, idx);
      expect_grant(idx, GS_S, HOME, 0, {what, ": second sharer"});
    end

    // the write that records the line and its retry both fail, and memory keeps E(1)
    tb_top.u_mem.berr_lines[l] = 1;
    tb_top.u_mem.berr_repeat[l] = 1;
    tb_top.u_mem.berr_keep_meta[l] = 1;
    data_before = data_writes(l);
    meta_before = meta_writes(l);
    err_count(ERR_AXI_WR, wr_err_before);
    err_count(ERR_META, meta_err_before);
    first = req_log.size();
    if (shared) begin
      evict_line(l, next_k);
    end else begin
      push_cmd(1, CMD_EVICT, l, tb_cycle);
      wait_idle();
      idx = last_rec(1, l, REQ_VICTIM_DIRTY, first);
      tb_check(idx >= 0 && req_log[idx].done, $sformatf("%s: dirty Victim not answered", what));
    end
    wait_idle();
    tb_top.wait_axi_quiet();
    wait_cycles(10);
    tb_top.u_mem.berr_keep_meta.delete(l);
    tb_check(data_writes(l) - data_before == (shared ? 0 : 1) &&
             meta_writes(l) - meta_before == (shared ? 2 : 1), $sformatf(
             "%s: %0d data writes and %0d metadata-only writes of line %h, expected %0d and %0d",
             what, data_writes(l) - data_before, meta_writes(l) - meta_before, l,
             shared ? 0 : 1, shared ? 2 : 1));
    err_count(ERR_AXI_WR, wr_err_after);
    err_count(ERR_META, meta_err_after);
    tb_check(wr_err_after - wr_err_before == 2 && meta_err_after - meta_err_before == 1,
             $sformatf("%s: %0d ERR_AXI_WR and %0d ERR_META logged, expected 2 and 1", what,
                       wr_err_after - wr_err_before, meta_err_after - meta_err_before));
    logged.push_back(l);
    expect_logged(ERR_META, logged, what);
    tb_check(meta_store[l] == old_meta, $sformatf(
             "%s: memory metadata %h after the failed writes, expected the older %h", what,
             meta_store[l], old_meta));

    // the lookup that takes no way
    prior = invwb_of(l);
    fwd_before = forwards_to(l, 1);
    data_before = data_writes(l);
    first = req_log.size();
    case (kind)
      "io_read": begin
        tb_top.u_tests.u_ext.io_req(IO_AGENT_BASE, REQ_IO_READ, l, '0, '0, '0, idx);
        tb_check(idx >= 0 && req_log[idx].done, $sformatf("%s: IoRead not answered", what));
      end
      "victim": begin
        push_cmd(4, CMD_EVICT, l, tb_cycle);
        idx = -1;
        while (idx < 0 || !req_log[idx].done) begin
          @(posedge clk);
          idx = last_rec(4, l, REQ_VICTIM_CLEAN, first);
        end
      end
      default: begin
        // the ReadUnique that follows UPG_FAIL is held in the fabric until agent 2 is done
        push_req(3, REQ_UPGRADE, l, tb_cycle);
        idx = -1;
        while (idx < 0 || agent_to_fab_q[3].size() != 0) begin
          @(posedge clk);
          idx = last_rec(3, l, REQ_UPGRADE, first);
        end
        fab_hold_next[3][CH_REQ] = REISSUE_HOLD;
        while (!req_log[idx].done) @(posedge clk);
        expect_grant(idx, GS_I, HOME, 0, {what, ": losing Upgrade"});
      end
    endcase
    expect_broadcast(l, prior, what);
    for (int a = 1; a <= 4; a++)
      tb_check(copy_of(a, l) == GS_I, $sformatf(
               "%s: agent %0d still holds line %h %s", what, a, l, copy_of(a, l).name()));
    wait_cycles(10);
    tb_top.wait_axi_quiet();
    tb_top.u_mon.model.dir_of(l, state, vec);
    tb_check(state == DIR_I, $sformatf("%s: the reference model holds %s", what, state.name()));
    tb_check(data_writes(l) == data_before, $sformatf(
             "%s: %0d data writes of line %h, which no agent held dirty", what,
             data_writes(l) - data_before, l));
    tb_check(meta_store[l] == meta_encode(state, vec), $sformatf(
             "%s: memory metadata %h after the lookup, the reference model's state is %h", what,
             meta_store[l], meta_encode(state, vec)));

    // agent 2's ReadShared
    prior = invwb_of(l);
    do_req(2, REQ_READ_SHARED, l, idx);
    expect_no_broadcast(l, prior, {what, ", then ReadShared"});
    expect_grant(idx, GS_E, HOME, 0, {what, ", then ReadShared"});
    tb_check(agent_data[2].exists(l) && agent_data[2][l] == golden_read(l), $sformatf(
             "%s, then ReadShared: reader holds %h, last written %h", what,
             agent_data[2].exists(l) ? agent_data[2][l] : '0, golden_read(l)));
    evict_line(l, next_k);
    tb_top.wait_axi_quiet();
    written_back = tb_cycle;
    tb_top.u_mon.model.dir_of(l, state, vec);
    tb_check(state == DIR_E && vec == agent_vec_t'(1) << 2, $sformatf(
             "%s: the reference model holds %s %b after the ReadShared", what, state.name(), vec));
    tb_check(meta_store[l] == meta_encode(state, vec), $sformatf(
             "%s: memory metadata %h once written back, the reference model's state is %h", what,
             meta_store[l], meta_encode(state, vec)));

    // the reissued ReadUnique finds E(2)
    if (kind == "upgrade") begin
      reissue = -1;
      while (reissue < 0 || !req_log[reissue].done) begin
        @(posedge clk);
        reissue = last_rec(3, l, REQ_READ_UNIQUE, first);
      end
      tb_check(req_log[reissue].commit_cycle > written_back, $sformatf(
               "%s: the reissued ReadUnique committed at %0d, before the write-back at %0d",
               what, req_log[reissue].commit_cycle, written_back));
      expect_grant(reissue, GS_E, 2, 0, {what, ": reissued ReadUnique"});
    end
    wait_idle();
    tb_check(forwards_to(l, 1) == fwd_before, $sformatf(
             "%s: %0d forwards of line %h to agent 1, which no longer holds it", what,
             forwards_to(l, 1) - fwd_before, l));
    err_count(ERR_META, meta_err_end);
    tb_check(meta_err_end == meta_err_after, $sformatf(
             "%s: %0d more ERR_META after the line entered the table", what,
             meta_err_end - meta_err_after));
  endtask

  // INJECT.META arms one uncorrectable word for the next read that returns directory state. The
  // reference model is told at the same write, and it expects the broadcast of the lookup that
  // decides from that word.
  task automatic inject_meta();
    tb_top.u_mon.model.meta_armed = 1'b1;
    reg_write(REG_INJECT, 32'h8);
  endtask

  task automatic clear_meta_log();
    reg_write(REG_IRQ_STATUS, 32'h1 << int'(ERR_META));
    reg_write(reg_err(int'(ERR_META), 3), 32'h0);
  endtask

  task automatic t_inject_meta(output string reason);
    int idx;
    int first;
    int next_k;
    int prior;
    line_addr_t a;
    line_addr_t b;
    line_addr_t c;
    line_addr_t f;
    line_addr_t g;
    line_addr_t fresh[4];
    reason = "";
    next_k = 100;
    a = make_md_line(90, 0);
    b = make_md_line(91, 0);
    c = make_md_line(92, 0);
    f = make_md_line(93, 0);
    g = make_md_line(94, 0);
    for (int i = 0; i < 4; i++) fresh[i] = make_md_line(95 + i, 0);

    // an uncached line: all 16 are asked, then the usual grant
    inject_meta();
    prior = invwb_of(c);
    do_req(2, REQ_READ_SHARED, c, idx);
    expect_broadcast(c, prior, "injected metadata error on an uncached line");
    expect_grant(idx, GS_E, HOME, 0, "injected metadata error on an uncached line");
    wait_cycles(10);
    tb_top.u_tests.expect_err_log(ERR_META, c, 2, 1, 0, "injected metadata error on an uncached line");
    expect_count(ERR_DIR_CE, 0, "injected metadata error on an uncached line");
    clear_meta_log();

    // A Modified in agent 1 and written back: the dirty answer to the broadcast serves the reader
    do_req(1, REQ_READ_UNIQUE, a, idx);
    store_now(1, a);
    evict_line(a, next_k);
    wait_idle();
    tb_top.wait_axi_quiet();
    inject_meta();
    prior = invwb_of(a);
    do_req(3, REQ_READ_SHARED, a, idx);
    expect_broadcast(a, prior, "injected metadata error on a line Modified elsewhere");
    expect_grant(idx, GS_E, HOME, 0, "injected metadata error on a line Modified elsewhere");
    tb_check(copy_of(1, a) == GS_I, "injected metadata error: the old owner kept its copy");
    wait_cycles(10);
    tb_top.u_tests.expect_err_log(ERR_META, a, 3, 1, 0, "injected metadata error on a line Modified elsewhere");
    clear_meta_log();

    // a directory-cache hit whose read supplies the data uses the word up without effect
    do_req(4, REQ_READ_SHARED, b, idx);
    do_req(5, REQ_READ_SHARED, b, idx);
    wait_idle();
    inject_meta();
    prior = invwb_of(b);
    do_req(6, REQ_READ_SHARED, b, idx);
    expect_no_broadcast(b, prior, "injected metadata error under a hit");
    expect_grant(idx, GS_S, HOME, 0, "injected metadata error under a hit");
    prior = invwb_of(fresh[0]);
    do_req(7, REQ_READ_SHARED, fresh[0], idx);
    expect_no_broadcast(fresh[0], prior, "miss after the hit used the injected error");
    expect_grant(idx, GS_E, HOME, 0, "miss after the hit used the injected error");
    wait_cycles(10);
    expect_count(ERR_META, 0, "injected metadata error under a hit");

    // a hit that forwards drops its read, so the error waits for the next miss
    do_req(8, REQ_READ_UNIQUE, g, idx);
    store_now(8, g);
    wait_idle();
    inject_meta();
    prior = invwb_of(g);
    do_req(9, REQ_READ_SHARED, g, idx);
    expect_no_broadcast(g, prior, "injected metadata error under a forward");
    expect_grant(idx, GS_S, 8, 0, "injected metadata error under a forward");
    wait_idle();
    prior = invwb_of(fresh[1]);
    do_req(10, REQ_READ_SHARED, fresh[1], idx);
    expect_broadcast(fresh[1], prior, "miss after a dropped read");
    expect_grant(idx, GS_E, HOME, 0, "miss after a dropped read");
    wait_cycles(10);
    tb_top.u_tests.expect_err_log(ERR_META, fresh[1], 10, 1, 0, "miss after a dropped read");
    clear_meta_log();

    // META written twice while armed arms one error
    inject_meta();
    reg_write(REG_INJECT, 32'h8);
    prior = invwb_of(fresh[2]);
    do_req(11, REQ_READ_SHARED, fresh[2], idx);
    expect_broadcast(fresh[2], prior, "first miss after META written twice");
    prior = invwb_of(fresh[3]);
    do_req(12, REQ_READ_SHARED, fresh[3], idx);
    expect_no_broadcast(fresh[3], prior, "second miss after META written twice");
    expect_grant(idx, GS_E, HOME, 0, "second miss after META written twice");
    wait_cycles(10);
    expect_count(ERR_META, 1, "META written twice");
    clear_meta_log();

    // the metadata-only read of an Upgrade that misses: answered as on I, and the ReadUnique
    // that follows decides from the good word in memory
    do_req(13, REQ_READ_SHARED, f, idx);
    do_req(14, REQ_READ_SHARED, f, idx);
    evict_line(f, next_k);
    wait_idle();
    tb_top.wait_axi_quiet();
    inject_meta();
    prior = invwb_of(f);
    first = req_log.size();
    push_req(13, REQ_UPGRADE, f, tb_cycle);
    wait_idle();
    tb_check(meta_reads(f) >= 1, "Upgrade after a writeback: no metadata-only read");
    tb_check(invwb_of(f) - prior == NUM_CACHE_AGENTS, $sformatf(
             "injected metadata error on an Upgrade: %0d INV_WB, expected 16", invwb_of(f) - prior));
    idx = last_rec(13, f, REQ_UPGRADE, first);
    expect_grant(idx, GS_I, HOME, 0, "Upgrade with an injected metadata error");
    idx = last_rec(13, f, REQ_READ_UNIQUE, first);
    expect_grant(idx, GS_E, HOME, 0, "ReadUnique after the failed Upgrade");
    wait_cycles(10);
    tb_top.u_tests.expect_err_log(ERR_META, f, 13, 1, 0, "Upgrade with an injected metadata error");
    expect_count(ERR_DIR_CE, 0, "injected metadata errors");
    expect_count(ERR_DIR_UE, 0, "injected metadata errors");
    expect_count(ERR_AXI_RD, 0, "injected metadata errors");
  endtask

  // REQ credits wait for CONTROL.MD_ENABLE; reset in mid-traffic with writebacks in flight
  task automatic t_reset_enable(output string reason);
    int idx;
    int first;
    longint written_cycle;
    longint release_cycle;
    bit err;
    line_addr_t l;
    reason = "";

    // no REQ credit without MD_ENABLE, even with the sweep long done
    tb_top.apply_reset(8, 0);
    release_cycle = tb_cycle + 2;
    tb_top.u_fabric.req_crd_first_cycle = -1;
    first = req_log.size();
    for (int a = 0; a < 8; a++) push_req(a, REQ_READ_UNIQUE, make_md_line(400 + a, 0), tb_cycle);
    wait_cycles(400);
    tb_check(tb_top.u_fabric.req_crd_first_cycle < 0,
             "MD enable: a REQ credit came before CONTROL.MD_ENABLE was set");
    expect_reg(REG_STATUS, 32'h1, 32'h3, "STATUS with the sweep done and MD_ENABLE clear");
    expect_reg(REG_CONTROL, 32'h0, 32'h1, "CONTROL before MD_ENABLE");
    reg_write(REG_CONTROL, 32'h0);
    wait_cycles(50);
    tb_check(tb_top.u_fabric.req_crd_first_cycle < 0, "MD enable: writing 0 handed out credits");
    reg_write(REG_CONTROL, 32'h1);
    written_cycle = tb_cycle;
    wait_cycles(20);
    tb_check(tb_top.u_fabric.req_crd_first_cycle >= 0 &&
                 tb_top.u_fabric.req_crd_first_cycle <= written_cycle + 8, $sformatf(
             "MD enable: first REQ credit at %0d, MD_ENABLE written at %0d",
             tb_top.u_fabric.req_crd_first_cycle,
             written_cycle
             ));
    expect_reg(REG_STATUS, 32'h3, 32'h3, "STATUS after MD_ENABLE");
    expect_reg(REG_CONTROL, 32'h1, 32'h1, "CONTROL after MD_ENABLE");
    wait_idle();
    for (int a = 0; a < 8; a++) begin
      idx = last_rec(a, make_md_line(400 + a, 0), REQ_READ_UNIQUE, first);
      expect_grant(idx, GS_E, HOME, 0, "request waiting for MD_ENABLE");
    end

    // traffic that keeps writebacks in flight: owned lines in a few sets, B errors on some
    for (int i = 0; i < 48; i++) begin
      l = make_md_line(410 + i % 4, 1 + i / 4);
      if (i % 7 == 0) tb_top.u_mem.berr_lines[l] = 1;
      push_req(i % NUM_CACHE_AGENTS, (i % 2 == 0) ? REQ_READ_UNIQUE : REQ_READ_SHARED, l,
               tb_cycle + i);
    end
    while (aw_meta_total == 0) @(posedge clk);
    wait_cycles(3);
    tb_check(!tb_idle(), "MD reset: the traffic ended before the reset");

    // reset, with MD_ENABLE written in the first cycle after it: credits still wait for the sweep
    tb_top.apply_reset(6, 0);
    tb_top.u_fabric.req_crd_first_cycle = -1;
    tb_top.u_mem.berr_lines.delete();
    @(posedge clk);
    @(posedge clk);
    release_cycle = tb_cycle + 1;
    tb_top.u_apb.apb_write(REG_CONTROL, 32'h1, err);
    tb_check(!err && tb_top.u_apb.last_wait == 1, $sformatf(
             "MD enable in the first cycle: error %0d after %0d access cycles",
             err,
             tb_top.u_apb.last_wait
             ));
    for (int a = 0; a < 16; a++) push_req(a, REQ_READ_UNIQUE, make_md_line(410 + a % 4, 1 + a),
                                          tb_cycle);
    wait_idle();
    tb_check(tb_top.u_fabric.req_crd_first_cycle >= release_cycle + MD_SWEEP_CYCLES &&
                 tb_top.u_fabric.req_crd_first_cycle <= release_cycle + MD_SWEEP_CYCLES + 16,
             $sformatf(
             "MD reset: first REQ credit %0d cycles after reset, expected after the %0d-cycle sweep",
             tb_top.u_fabric.req_crd_first_cycle - release_cycle,
             MD_SWEEP_CYCLES
             ));
    // memory was zeroed with the reset, so nobody owns a line: no forward to a stale owner
    first = req_log.size();
    for (int a = 0; a < 16; a++) begin
      l = make_md_line(410 + a % 4, 1 + a);
      do_req((a + 3) % 16, REQ_READ_SHARED, l, idx);
      expect_grant(idx, GS_S, a, 0, "MD reset: line owned after the reset");
    end
    expect_count(ERR_META, 0, "MD reset");
  endtask

  // Targets

  task automatic fill_sets_dirty(int first_set, int sets, int k0);
    for (int s = 0; s < sets; s++)
    for (int k = 0; k < MD_CACHE_WAYS; k++)
      push_req((s + k) % FILLER, REQ_READ_SHARED, make_md_line(first_set + s, k0 + k), tb_cycle);
    wait_idle();
  endtask

  // AXI read within 3 cycles of acceptance for misses that each evict a dirty entry
  task automatic t_target_ar_latency_miss(output string reason);
    int idx;
    int evicting;
    int written;
    longint worst;
    longint lat;
    line_addr_t l;
    reason = "";
    fill_sets_dirty(450, 16, 0);
    worst = 0;
    evicting = 0;
    for (int i = 0; i < 16; i++) begin
      l = make_md_line(450 + i, 50);
      written = int'(aw_meta_total);
      do_req(i, (i % 2 == 1) ? REQ_READ_UNIQUE : REQ_READ_SHARED, l, idx);
      wait_cycles(5);
      if (int'(aw_meta_total) > written) evicting++;
      if (!tb_top.u_mem.first_ar_cycle.exists(l)) begin
        tb_error($sformatf("target_ar_latency_miss: no AXI read for line %h", l));
        continue;
      end
      lat = tb_top.u_mem.first_ar_cycle[l] - req_log[idx].first_send_cycle;
      if (lat > worst) worst = lat;
    end
    $display(
        "MEASURE target_ar_latency_miss worst %0d cycles from REQ to ARVALID on directory-cache misses that evict dirty entries (target 3), %0d of 16 evicted",
        worst, evicting);
    tb_check(evicting == 16, $sformatf(
             "target_ar_latency_miss: only %0d of 16 misses wrote a dirty entry back", evicting));
    tb_check(worst <= 3, $sformatf("target_ar_latency_miss missed: %0d cycles", worst));
    if (worst > 3) reason = $sformatf("target missed: AR after %0d cycles, target 3", worst);
  endtask

  // Forward on a directory-cache miss: the owner is known only from the line's metadata
  task automatic t_target_fwd_latency_miss(output string reason);
    int idx;
    int next_k;
    longint worst;
    longint best;
    longint lat;
    int owner;
    int reader;
    line_addr_t l;
    reason = "";
    worst = 0;
    best = -1;
    next_k = 100;
    for (int i = 0; i < 8; i++) begin
      l = make_md_line(470 + i, 0);
      owner = i;
      reader = 8 + (i % 6);
      do_req(owner, REQ_READ_UNIQUE, l, idx);
      store_now(owner, l);
      evict_line(l, next_k);
      wait_idle();
      tb_top.wait_axi_quiet();
      do_req(reader, (i % 2 == 1) ? REQ_READ_UNIQUE : REQ_READ_SHARED, l, idx);
      expect_grant(idx, (i % 2 == 1) ? GS_M : GS_S, owner, 0, "forward on a directory-cache miss");
      if (req_log[idx].service_cycle < 0) begin
        tb_error($sformatf("target_fwd_latency_miss: no forward for line %h", l));
        continue;
      end
      lat = req_log[idx].service_cycle - req_log[idx].first_send_cycle;
      if (lat > worst) worst = lat;
      if (best < 0 || lat < best) best = lat;
      wait_cycles(5);
    end
    // the last writeback's B is still on its way, and a missed target skips the end-of-test wait
    wait_idle();
    tb_top.wait_axi_quiet();
    $display(
        "MEASURE target_fwd_latency_miss worst %0d best %0d cycles from REQ to forward on a directory-cache miss with %0d-cycle memory (target 6)",
        worst, best, knob_axi_fixed_lat);
    tb_check(worst <= 6, $sformatf("target_fwd_latency_miss missed: %0d cycles", worst));
    if (worst > 6) reason = $sformatf("target missed: forward after %0d cycles, target 6", worst);
  endtask

  // Outbound data channel with 64 reads in flight, 100-cycle memory and a directory cache full
  // of dirty entries, so every install writes one back
  task automatic t_target_dat_busy_dirty(output string reason);
    longint busy;
    longint commits0;
    longint written0;
    longint commits;
    longint written;
    int window;
    int in_flight_min;
    real ratio;
    reason = "";
    window = 3000;
    while (tb_top.u_mon.model.commits < MD_CACHE_ENTRIES + 256) @(posedge clk);
    commits0 = longint'(tb_top.u_mon.model.commits);
    written0 = aw_meta_total;
    busy = 0;
    in_flight_min = 1000;
    for (int c = 0; c < window; c++) begin
      @(posedge clk);
      if (tb_top.home_fab_dat_valid) busy++;
      if (tb_top.u_mem.reads_open + tb_top.u_mem.reads.size() < in_flight_min)
        in_flight_min = tb_top.u_mem.reads_open;
    end
    commits = longint'(tb_top.u_mon.model.commits) - commits0;
    written = aw_meta_total - written0;
    ratio = 100.0 * real'(busy) / real'(window);
    $display(
        "MEASURE target_dat_busy_dirty %0.1f%% of %0d cycles with DAT valid (target 95%%), %0d installs and %0d metadata writebacks in the window, reads open at least %0d",
        ratio, window, commits, written, in_flight_min);
    tb_check(written + 64 >= commits && commits > 0, $sformatf(
             "target_dat_busy_dirty: %0d writebacks for %0d installs, the cache was not full of dirty entries",
             written,
             commits
             ));
    tb_check(ratio >= 95.0, $sformatf("target_dat_busy_dirty missed: %0.1f%%", ratio));
    if (ratio < 95.0) reason = $sformatf("target missed: DAT busy %0.1f%%, target 95%%", ratio);
    while (!tb_idle()) @(posedge clk);
  endtask

  // Random traffic over a few directory-cache sets
  task automatic t_random_writeback(string name, output string reason);
    tb_top.u_tests.t_random(reason);
    $display("%s: %0d metadata writebacks, %0d metadata-only reads", name, aw_meta_total,
             ar_meta.size());
    tb_check(aw_meta_total > 0, $sformatf("%s: no directory-cache entry was written back", name));
    tb_top.u_tests.u_races.random_summary(name);
  endtask

  // Design review row 27: a ReadShared head of A whose speculative read meets the writeback of
  // A's dirty entry, which leaves the read's data usable and its metadata stale, and which reaches
  // D0 only after that writeback's B and the end of the read. D0 takes a lookup only while four
  // writeback entries are free, so 60 writebacks are kept waiting for B and the 61st stalls D0
  // with A's head in front of it.
  localparam int EARLY_SET = 450;
  localparam int EARLY_FILL_SET = 400;
  localparam int EARLY_LATE_SET = 460;
  localparam int EARLY_HELD = MD_WB_ENTRIES - 4;
  localparam int EARLY_LATE = 10;
  localparam int EARLY_BUSY_HOLD = 2000;
  localparam int EARLY_A_HOLD = 100;

  task automatic wait_until_meta_writes(longint count, int limit, string what);
    int waited;
    waited = 0;
    while (aw_meta_total < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    tb_check(aw_meta_total >= count, $sformatf(
             "early read set-up: %s, %0d metadata writes seen, %0d expected", what, aw_meta_total,
             count));
  endtask

  task automatic t_early_ended_read(output string reason);
    int idx;
    int busy_idx;
    int first;
    int waited;
    int granted;
    logic [31:0] pass_count;
    logic [31:0] pass_stalled;
    logic [31:0] pass_written;
    logic [31:0] pass_released;
    longint release_cycle;
    longint written_before;
    line_addr_t a;
    line_addr_t b;
    line_addr_t stall_line;
    line_addr_t held_line;
    line_addr_t late[$];
    logic [META_W-1:0] shared_word;
    reason = "";
    a = make_md_line(EARLY_SET, 0);
    b = make_md_line(EARLY_SET, 20);

    // A dirty in the directory cache as S{1, 3}, the other seven ways owned by agent 0
    do_req(1, REQ_READ_SHARED, a, idx);
    do_req(3, REQ_READ_SHARED, a, idx);
    for (int k = 1; k < MD_CACHE_WAYS; k++)
      push_req(0, REQ_READ_UNIQUE, make_md_line(EARLY_SET, k), tb_cycle);
    wait_idle();

    // 60 writebacks of other sets held waiting for B
    tb_top.u_mem.b_hold_meta = 1;
    for (int s = 0; s < 8; s++)
    for (int k = 0; k < MD_CACHE_WAYS; k++)
      push_req(12 + s % 4, REQ_READ_UNIQUE, make_md_line(EARLY_FILL_SET + s, k), tb_cycle);
    wait_idle();
    written_before = aw_meta_total;
    for (int i = 0; i < EARLY_HELD; i++)
      push_req(12 + i % 4, REQ_READ_SHARED, make_md_line(EARLY_FILL_SET + i % 8, 8 + i / 8),
               tb_cycle);
    wait_idle();
    wait_cycles(20);
    tb_check(tb_top.u_mem.held_b_count() == EARLY_HELD && aw_meta_total - written_before == EARLY_HELD,
             $sformatf("early read set-up: %0d metadata writes, %0d wait for B, expected %0d",
                       aw_meta_total - written_before, tb_top.u_mem.held_b_count(), EARLY_HELD));

    // the other seven ways of A's set busy, each with a CompAck held in the fabric
    first = req_log.size();
    for (int k = 1; k < MD_CACHE_WAYS; k++) begin
      fab_hold_next[3+k][CH_RSP] += EARLY_BUSY_HOLD;
      push_req(3 + k, REQ_READ_SHARED, make_md_line(EARLY_SET, k), tb_cycle);
    end
    waited = 0;
    granted = 0;
    while (waited < 200 && granted < MD_CACHE_WAYS - 1) begin
      @(posedge clk);
      waited++;
      granted = 0;
      for (int i = first; i < req_log.size(); i++) if (req_log[i].done) granted++;
    end
    tb_check(granted == MD_CACHE_WAYS - 1, $sformatf(
             "early read set-up: %0d of the %0d ReadShared requests that keep A's set busy were granted",
             granted, MD_CACHE_WAYS - 1));

    // A's own way busy as well while B's first pass looks for a way, so B waits for its metadata
    // without installing and takes A's way only at its replay
    fab_hold_next[13][CH_RSP] += EARLY_A_HOLD;
    do_req(13, REQ_READ_SHARED, a, busy_idx);
    waited = 0;
    while (!req_log[busy_idx].done && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    tb_check(req_log[busy_idx].done, "early read set-up: the ReadShared that keeps A busy was not granted");

    // B misses in A's set and ten lines miss elsewhere, all with late metadata
    tb_top.u_mem.read_latency_next[b] = 300;
    push_req(11, REQ_READ_SHARED, b, tb_cycle);
    for (int j = 0; j < EARLY_LATE; j++) begin
      late.push_back(make_md_line(EARLY_LATE_SET + j, 0));
      tb_top.u_mem.read_latency_next[late[j]] = 300;
      push_req(FILLER, REQ_READ_SHARED, late[j], tb_cycle + 1);
    end
    wait_cycles(30);

    // a miss with early metadata writes back a 61st entry, so D0 stalls
    stall_line = make_md_line(EARLY_FILL_SET, 30);
    tb_top.u_mem.read_latency_next[stall_line] = 10;
    push_req(14, REQ_READ_SHARED, stall_line, tb_cycle);
    wait_until_meta_writes(written_before + EARLY_HELD + 1, 200,
                           "the miss that fills the writeback queue");
    held_line = last_meta_line;
    wait_cycles(EARLY_A_HOLD);
    tb_top.u_tests.read_event_count(PERF_DIR_PASS, pass_count);

    // A's ReadShared is allocated and its read issued while D0 stalls
    early_line = a;
    early_reader = 2;
    early_comp_beats = 0;
    tb_top.u_mem.read_latency_next[a] = 400;
    first = req_log.size();
    push_req(2, REQ_READ_SHARED, a, tb_cycle);
    waited = 0;
    while (early_ar_cycle.size() == 0 && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(20);
    tb_top.u_tests.read_event_count(PERF_DIR_PASS, pass_stalled);
    tb_check(early_ar_cycle.size() == 1 && early_ar_len[0] == 1, $sformatf(
             "early read: %0d AXI reads of A at allocation, expected one line read",
             early_ar_cycle.size()));
    tb_check(pass_stalled == pass_count, $sformatf(
             "early read set-up: %0d lookups entered D0 with three writeback entries free",
             pass_stalled - pass_count));

    // one B released: B's metadata replay evicts A, and the writeback of A stalls D0 again
    wait_cycles(300);
    tb_top.u_mem.release_b(held_line);
    waited = 0;
    while (early_aw_cycle.size() == 0 && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    tb_check(early_aw_cycle.size() == 1, "early read set-up: B's miss did not write A's entry back");
    tb_check(early_r_end.size() > 0 && early_r_end[0] < 0,
             "early read set-up: A's read ended before the writeback of A was issued");
    idx = last_rec(2, a, REQ_READ_SHARED, first);
    wait_cycles(10);
    tb_top.u_tests.read_event_count(PERF_DIR_PASS, pass_written);
    waited = 0;
    while ((early_r_end.size() == 0 || early_r_end[0] < 0) && waited < 600) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(10);
    tb_check(idx >= 0 && !req_log[idx].done && req_log[idx].commit_cycle < 0,
             "early read set-up: A's head was decided before the writeback's B");
    tb_check(early_ar_cycle.size() == 1, $sformatf(
             "early read: %0d AXI reads of A before the writeback's B, expected the one at allocation",
             early_ar_cycle.size()));

    // A's B: the head's first pass finds no state, reads the metadata alone and uses the data
    // of its first read
    tb_top.u_tests.read_event_count(PERF_DIR_PASS, pass_released);
    tb_check(pass_released == pass_written, $sformatf(
             "early read set-up: %0d lookups entered D0 while A's writeback waited for B",
             pass_released - pass_written));
    release_cycle = tb_cycle;
    tb_top.u_mem.release_b(a);
    waited = 0;
    while (idx >= 0 && !req_log[idx].done && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    expect_grant(idx, GS_S, HOME, 0, "ReadShared of A after its writeback");
    $display("md_early_ended_read: A read at %0d (ended %0d), written back at %0d, B at %0d",
             early_ar_cycle[0], early_r_end[0], early_aw_cycle[0], early_b_cycle[0]);
    for (int i = 1; i < early_ar_cycle.size(); i++)
      $display("md_early_ended_read: A read again at %0d with ARLEN %0d (ended %0d)",
               early_ar_cycle[i], early_ar_len[i], early_r_end[i]);
    tb_check(early_b_cycle[0] > release_cycle, "early read: the writeback's B came before its release");
    tb_check(early_ar_cycle.size() == 2, $sformatf(
             "early read: %0d AXI reads of A in all, expected the line read and one metadata read",
             early_ar_cycle.size()));
    for (int i = 1; i < early_ar_cycle.size(); i++)
      tb_check(early_ar_len[i] == 0, $sformatf(
               "early read: read %0d of A has ARLEN %0d, expected a metadata-only read", i,
               early_ar_len[i]));

    // the state the writeback put in memory decides, and the first read serves
    shared_word = meta_encode(DIR_S, agent_vec_t'((1 << 1) | (1 << 3) | (1 << 13)));
    tb_check(early_aw_user[0] == shared_word, $sformatf(
             "early read: A written back with AWUSER %h, expected S{1, 3, 13} (%h)", early_aw_user[0],
             shared_word));
    if (early_ar_cycle.size() >= 2) begin
      tb_check(early_ar_cycle[1] > early_b_cycle[0], $sformatf(
               "early read: A read at %0d, before the writeback's B at %0d", early_ar_cycle[1],
               early_b_cycle[0]));
      tb_check(early_r_end[1] >= 0 && early_r_meta[1] == shared_word, $sformatf(
               "early read: the metadata read returned %h, expected %h", early_r_meta[1],
               shared_word));
      tb_check(idx >= 0 && req_log[idx].commit_cycle > early_r_end[1], $sformatf(
               "early read: A's head committed at %0d, before its metadata read ended at %0d",
               idx >= 0 ? req_log[idx].commit_cycle : -1, early_r_end[1]));
    end
    tb_check(early_comp_beats == BEATS && early_comp_data == early_r_data[0] &&
             early_comp_data == golden_read(a), $sformatf(
             "early read: COMP_DATA %h, first read %h, last written %h", early_comp_data,
             early_r_data[0], golden_read(a)));
    early_reader = -1;

    tb_top.u_mem.release_all_b();
    wait_idle();
  endtask

  // Agents 0 to 11 are granted E on fresh lines while the fabric holds their COMP_ACKs. The
  // COMP_ACKs then reach the home one per cycle, each in the same cycle as its agent's
  // VICTIM_CLEAN of the line. Every Victim must get VIC_ACK and leave I in memory with one
  // metadata-only write.
  task automatic t_victim_compack_burst(output string reason);
    int burst;
    int recs[int];
    int first;
    int idx;
    int done;
    int guard;
    line_addr_t lines[int];
    reason = "";
    burst  = (POOL_SHARED_SIZE < 12) ? POOL_SHARED_SIZE : 12;

    // the grants, with every COMP_ACK held
    for (int a = 0; a < burst; a++) tb_top.u_fabric.pair_held[a] = 1;
    first = req_log.size();
    for (int a = 0; a < burst; a++) begin
      lines[a] = make_md_line(360 + 5 * a, 40);
      push_req(a, REQ_READ_UNIQUE, lines[a], tb_cycle);
    end
    done = 0;
    guard = 0;
    while (done < burst && guard < 2000) begin
      @(posedge clk);
      guard++;
      done = 0;
      for (int a = 0; a < burst; a++) begin
        idx = tb_top.u_tests.last_rec(a, lines[a], REQ_READ_UNIQUE, first);
        if (idx >= 0 && req_log[idx].done) done++;
      end
    end
    tb_check(done == burst, $sformatf("victim burst: %0d of %0d ReadUniques granted", done, burst));
    for (int a = 0; a < burst; a++) tb_top.u_tests.expect_state(a, lines[a], GS_E, "victim burst");

    // each owner's Victim, released with its COMP_ACK
    for (int a = 0; a < burst; a++) push_cmd(a, CMD_EVICT, lines[a], tb_cycle);
    wait_cycles(10);
    burst_ack_cycle.delete();
    burst_victim_cycle.delete();
    for (int a = 0; a < burst; a++) tb_top.u_fabric.pair_order.push_back(a);
    wait_idle();
    tb_top.wait_axi_quiet();
    wait_cycles(10);

    for (int a = 0; a < burst; a++) begin
      tb_check(burst_ack_cycle.exists(a) && burst_victim_cycle.exists(a
               ) && burst_ack_cycle[a] == burst_victim_cycle[a], $sformatf(
               "victim burst: agent %0d's COMP_ACK at cycle %0d, its Victim at %0d",
               a,
               burst_ack_cycle.exists(
                   a
               ) ? burst_ack_cycle[a] : -1,
               burst_victim_cycle.exists(
                   a
               ) ? burst_victim_cycle[a] : -1
               ));
      idx = tb_top.u_tests.last_rec(a, lines[a], REQ_VICTIM_CLEAN, first);
      tb_check(idx >= 0 && req_log[idx].done && req_log[idx].data_src == HOME, $sformatf(
               "victim burst: agent %0d's VICTIM_CLEAN of line %h got no VIC_ACK", a, lines[a]));
      tb_check(meta_writes(lines[a]) == 1, $sformatf(
               "victim burst: line %h had %0d metadata-only writes, expected one of I",
               lines[a],
               meta_writes(
                   lines[a]
               )
               ));
      tb_check(meta_store.exists(lines[a]) && meta_store[lines[a]] == meta_encode(DIR_I, '0),
               $sformatf(
               "victim burst: memory holds metadata %h for line %h, expected I",
               meta_store.exists(
                   lines[a]
               ) ? meta_store[lines[a]] : '0,
               lines[a]
               ));
    end
    if (burst_ack_cycle.exists(0) && burst_ack_cycle.exists(burst - 1))
      $display(
          "MEASURE md_victim_compack_burst %0d COMP_ACK and Victim pairs from cycle %0d to %0d",
          burst,
          burst_ack_cycle[0],
          burst_ack_cycle[burst-1]
      );
  endtask

  function automatic bit owns(string name);
    return name inside {"md_writeback_held", "md_writeback_race", "md_park_all_busy", "md_victim_miss",
                        "md_stream_one_read", "md_meta_read_error", "md_meta_ecc",
                        "md_meta_write_error", "md_reset_enable", "target_ar_latency_miss",
                        "target_fwd_latency_miss", "target_dat_busy_dirty", "random_md_writeback",
                        "random_md_mixed", "md_inject_meta", "md_early_ended_read",
                        "md_bresp_victim", "md_bresp_atomic", "md_bresp_io_write",
                        "md_victim_compack_burst", "md_hu_io_read", "md_hu_victim",
                        "md_hu_upgrade"};
  endfunction

  function automatic bit configure(string name);
    if (!owns(name)) return 0;
    case (name)
      "md_writeback_race": begin
        knob_axi_fixed_lat = 200;
        knob_watchdog = 5000;
      end
      "md_reset_enable": knob_chk_reset_edge = 1;
      "md_early_ended_read": begin
        knob_fab_delay_min = 1;
        knob_fab_delay_max = 1;
      end
      // reads come back after the lookups that drop them
      "md_inject_meta": knob_axi_fixed_lat = 40;
      "target_ar_latency_miss": begin
        knob_fab_delay_min = 1;
        knob_fab_delay_max = 1;
        knob_axi_lat_min   = 10;
        knob_axi_lat_max   = 10;
      end
      "target_fwd_latency_miss": begin
        knob_fab_delay_min = 1;
        knob_fab_delay_max = 1;
        knob_axi_fixed_lat = 100;
      end
      "target_dat_busy_dirty": begin
        knob_fab_delay_min = 1;
        knob_fab_delay_max = 1;
        knob_fab_dat_depth = 63;
        knob_fab_snp_depth = 16;
        knob_axi_fixed_lat = 100;
        knob_rnd_reqs = 400;
        knob_rnd_fresh = 1;
        knob_rnd_ru_pct = 0;
        knob_rnd_max_out = 4;
        knob_rnd_gap_max = 0;
      end
      "random_md_writeback", "random_md_mixed": begin
        knob_en_upgrade = 1;
        knob_en_victim = 1;
        knob_rnd_reqs = 200;
        knob_rnd_md_sets = 3;
        knob_rnd_lines = 3 * 40;
        knob_rnd_capacity = 20;
        knob_rnd_reuse_pct = 50;
        knob_rnd_evict_pct = 15;
        knob_rnd_ru_pct = 50;
        knob_rnd_upgrade_pct = 60;
        knob_rnd_store_pct = 20;
        knob_rnd_max_out = 3;
        if (name == "random_md_mixed") begin
          knob_en_atomic = 1;
          knob_rnd_atomic_pct = 15;
          knob_en_io = 1;
          knob_rnd_io_reqs = 60;
          knob_fab_delay_max = 25;
          knob_fab_idle_pct = 30;
          knob_fab_retry_ready_pct = 50;
          knob_fab_crd_ret_max = 3;
          knob_fab_snp_depth = 3;
          knob_fab_rsp_depth = 2;
          knob_fab_dat_depth = 4;
          knob_axi_lat_min = 2;
          knob_axi_lat_max = 120;
          knob_axi_arready_pct = 60;
          knob_axi_awready_pct = 50;
          knob_axi_wready_pct = 60;
          knob_axi_rvalid_pct = 70;
          knob_axi_bvalid_pct = 60;
        end
      end
      default: ;
    endcase
    return 1;
  endfunction

  task automatic run(string name, output string reason);
    reason = "";
    if (tb_variant_md == 0) begin
      reason = $sformatf("%s runs on the MD build only", name);
      return;
    end
    case (name)
      "md_writeback_held": t_writeback_held(reason);
      "md_writeback_race": t_writeback_race(reason);
      "md_park_all_busy": t_park_all_busy(reason);
      "md_victim_miss": t_victim_miss(reason);
      "md_stream_one_read": t_stream_one_read(reason);
      "md_meta_read_error": t_meta_read_error(reason);
      "md_meta_ecc": t_meta_ecc(reason);
      "md_meta_write_error": t_meta_write_error(reason);
      "md_reset_enable": t_reset_enable(reason);
      "md_inject_meta": t_inject_meta(reason);
      "md_early_ended_read": t_early_ended_read(reason);
      "md_bresp_victim": t_bresp_sole_write("victim", reason);
      "md_bresp_atomic": t_bresp_sole_write("atomic", reason);
      "md_bresp_io_write": t_bresp_sole_write("io_write", reason);
      "md_victim_compack_burst": t_victim_compack_burst(reason);
      "md_hu_io_read": t_hu_no_way("io_read", reason);
      "md_hu_victim": t_hu_no_way("victim", reason);
      "md_hu_upgrade": t_hu_no_way("upgrade", reason);
      "target_ar_latency_miss": t_target_ar_latency_miss(reason);
      "target_fwd_latency_miss": t_target_fwd_latency_miss(reason);
      "target_dat_busy_dirty": t_target_dat_busy_dirty(reason);
      "random_md_writeback", "random_md_mixed": t_random_writeback(name, reason);
      default: reason = $sformatf("unknown test %s", name);
    endcase
  endtask

  // Dispatch
  `WF_TB_DISPATCH(owns(tb_test_name))

endmodule
