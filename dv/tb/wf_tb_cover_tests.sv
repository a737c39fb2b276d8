// Top-level tests aimed at the cover bins of the commit and message crosses
`include "wf_tb_dispatch.svh"

module wf_tb_cover_tests
  import wf_pkg::*;
  import wf_tb_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  localparam int REQUESTER = 0;
  localparam int OTHER = 1;
  localparam int THIRD = 2;
  localparam int LEAD = 3;
  localparam int WAITER_BASE = 8;
  localparam int IO_AGENT = IO_AGENT_BASE;
  localparam logic [APB_ADDR_W-1:0] REG_INJECT = 12'h00C;

  // How the line reaches the state the request finds
  typedef enum int {
    LEAD_NONE,
    LEAD_ATOMIC,
    LEAD_READ_UNIQUE,
    LEAD_READ_SHARED
  } lead_e;

  typedef struct {
    req_opcode_e opcode;
    dir_state_e  state;
    int          agent;
    bit          shared_with_requester;
    bit          owned_by_requester;
    bit          dirty;
    lead_e       lead;
  } scenario_t;

  int lines_used;
  int scenarios_run;

  initial begin
    lines_used = 0;
    scenarios_run = 0;
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_idle();
    @(posedge clk);
    while (!tb_idle()) @(posedge clk);
  endtask

  task automatic reg_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    bit err;
    tb_top.u_apb.apb_write(addr, data, err);
    tb_check(!err, $sformatf("cover: PSLVERR on the write of %h", addr));
  endtask

  // Fresh lines, one per scenario, spread over MD sets and SF sets alike
  function automatic line_addr_t next_line();
    int n;
    n = lines_used++;
    return make_md_line(17 + (n * 5) % 480, 40 + n / 96);
  endfunction

  function automatic int depth_bin(int waiters);
    return (waiters >= 2) ? 2 : waiters;
  endfunction

  function automatic string chain_key(req_opcode_e opcode, dir_state_e state, int depth, bit hit);
    return $sformatf("%s/%s/%0d/%0d", opcode.name(), state.name(), depth_bin(depth), hit);
  endfunction

  function automatic int chain_seen(req_opcode_e opcode, dir_state_e state, int depth, bit hit);
    string key;
    key = chain_key(opcode, state, depth, hit);
    if (!tb_top.u_mon.u_cov.chain_count.exists(key)) return 0;
    return tb_top.u_mon.u_cov.chain_count[key];
  endfunction

  // The scenario of each request type and directory state, all from conforming agents
  function automatic scenario_t plan(req_opcode_e opcode, dir_state_e state, int n);
    scenario_t s;
    s.opcode = opcode;
    s.state = state;
    s.agent = (opcode inside {REQ_IO_READ, REQ_IO_WRITE, REQ_IO_WRITE_PARTIAL}) ? IO_AGENT : REQUESTER;
    s.shared_with_requester = 0;
    s.owned_by_requester = 0;
    s.dirty = n[0];
    s.lead = LEAD_NONE;
    case (opcode)
      REQ_UPGRADE: begin
        // the requester is a sharer; a lost Upgrade finds what an earlier request left
        s.shared_with_requester = 1;
        if (state == DIR_I) s.lead = LEAD_ATOMIC;
        if (state == DIR_E) s.lead = LEAD_READ_UNIQUE;
      end
      REQ_VICTIM_CLEAN: begin
        s.dirty = 0;
        if (state == DIR_E) s.owned_by_requester = 1;
        else s.shared_with_requester = 1;
        if (state == DIR_I) s.lead = LEAD_ATOMIC;
      end
      REQ_VICTIM_DIRTY: begin
        // only an owner sends it; the other states come from a snoop of its victim buffer
        s.owned_by_requester = 1;
        s.dirty = 1;
        if (state == DIR_I) s.lead = LEAD_ATOMIC;
        if (state == DIR_S) s.lead = LEAD_READ_SHARED;
      end
      default: ;
    endcase
    return s;
  endfunction

  // Directory state of a fresh line, built by ordinary requests
  task automatic set_up(scenario_t s, line_addr_t line_addr);
    if (s.shared_with_requester) begin
      push_req(OTHER, REQ_READ_SHARED, line_addr, tb_cycle);
      wait_idle();
      push_req(REQUESTER, REQ_READ_SHARED, line_addr, tb_cycle);
      wait_idle();
      return;
    end
    if (s.owned_by_requester) begin
      push_req(REQUESTER, REQ_READ_UNIQUE, line_addr, tb_cycle);
      wait_idle();
      if (s.dirty) push_cmd(REQUESTER, CMD_STORE, line_addr, tb_cycle);
      wait_idle();
      return;
    end
    case (s.state)
      DIR_S: begin
        push_req(OTHER, REQ_READ_SHARED, line_addr, tb_cycle);
        wait_idle();
        push_req(THIRD, REQ_READ_SHARED, line_addr, tb_cycle);
        wait_idle();
      end
      DIR_E: begin
        push_req(OTHER, REQ_READ_UNIQUE, line_addr, tb_cycle);
        wait_idle();
        if (s.dirty) push_cmd(OTHER, CMD_STORE, line_addr, tb_cycle);
        wait_idle();
      end
      default: ;
    endcase
  endtask

  // One request found in a given state with a given number of requests queued behind it
  task automatic run_scenario(scenario_t s, int waiters);
    line_addr_t line_addr;
    longint start;
    int seen_before;
    bit hit;
    line_addr = next_line();
    set_up(s, line_addr);
    hit = s.state != DIR_I;
    seen_before = chain_seen(s.opcode, s.state, waiters, hit);

    start = tb_cycle;
    case (s.lead)
      LEAD_ATOMIC: push_req(LEAD, REQ_ATOMIC, line_addr, start, ATM_ADD);
      LEAD_READ_UNIQUE: push_req(OTHER, REQ_READ_UNIQUE, line_addr, start);
      LEAD_READ_SHARED: push_req(OTHER, REQ_READ_SHARED, line_addr, start);
      default: ;
    endcase
    if (s.lead != LEAD_NONE) start += 2;
    if (s.opcode inside {REQ_VICTIM_CLEAN, REQ_VICTIM_DIRTY})
      push_cmd(s.agent, CMD_EVICT, line_addr, start);
    else push_req(s.agent, s.opcode, line_addr, start, ATM_ADD);
    for (int w = 0; w < waiters; w++)
      push_req(WAITER_BASE + w, REQ_READ_SHARED, line_addr, start + 1);
    wait_idle();

    scenarios_run++;
    tb_check(chain_seen(s.opcode, s.state, waiters, hit) > seen_before, $sformatf(
             "cover: %s from agent %0d on line %h did not commit as %s", s.opcode.name(), s.agent,
             line_addr, chain_key(s.opcode, s.state, waiters, hit)));
  endtask

  // Every request type in every directory state, alone and with one and three requests behind
  task automatic t_chain(output string reason);
    req_opcode_e ops[$];
    dir_state_e states[$];
    int depths[3];
    scenario_t s;
    int n;
    reason = "";
    ops = '{REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE, REQ_VICTIM_CLEAN, REQ_VICTIM_DIRTY,
            REQ_ATOMIC, REQ_IO_READ, REQ_IO_WRITE, REQ_IO_WRITE_PARTIAL};
    states = '{DIR_I, DIR_S, DIR_E};
    depths = '{0, 1, 3};
    n = 0;
    foreach (ops[o])
    foreach (states[st])
    foreach (depths[d]) begin
      s = plan(ops[o], states[st], n++);
      run_scenario(s, depths[d]);
    end
    $display("cover_chain: %0d scenarios", scenarios_run);
  endtask

  // Holders unknown: a double-bit error in the owner's entry, then a request with waiters behind
  task automatic t_unknown(output string reason);
    req_opcode_e ops[$];
    int depths[3];
    line_addr_t line_addr;
    longint start;
    reason = "";
    ops = '{REQ_READ_SHARED, REQ_ATOMIC, REQ_IO_WRITE, REQ_IO_READ};
    depths = '{0, 1, 3};
    foreach (ops[o])
    foreach (depths[d])
    for (int dirty = 0; dirty < 2; dirty++) begin
      line_addr = next_line();
      reg_write(REG_INJECT, 32'h2);
      push_req(OTHER, REQ_READ_UNIQUE, line_addr, tb_cycle);
      wait_idle();
      if (dirty != 0) push_cmd(OTHER, CMD_STORE, line_addr, tb_cycle);
      wait_idle();
      start = tb_cycle;
      push_req(ops[o] inside {REQ_IO_WRITE, REQ_IO_READ} ? IO_AGENT : REQUESTER, ops[o], line_addr,
               start, ATM_ADD);
      for (int w = 0; w < depths[d]; w++)
        push_req(WAITER_BASE + w, REQ_READ_SHARED, line_addr, start + 1);
      wait_idle();
      tb_check(state_of(OTHER, line_addr) == GS_I || ops[o] == REQ_IO_READ, $sformatf(
               "cover: agent %0d keeps line %h after the holders-unknown broadcast", OTHER,
               line_addr));
      scenarios_run++;
    end
    $display("cover_unknown: %0d scenarios", scenarios_run);
  endtask

  // Random traffic of every request type, either on a few lines or with the tracker kept full
  task automatic t_random(output string reason);
    reason = "";
    wait_cycles(10);
    while (!tb_idle() || tb_completions == 0) @(posedge clk);
  endtask

  function automatic bit owns(string name);
    return name inside {"cover_chain", "cover_unknown", "cover_mix", "cover_load"};
  endfunction

  function automatic bit configure(string name);
    if (!owns(name)) return 0;
    knob_en_upgrade = 1;
    knob_en_victim  = 1;
    knob_en_atomic  = 1;
    knob_en_io      = 1;
    case (name)
      "cover_chain", "cover_unknown": begin
        knob_fab_delay_min = 1;
        knob_fab_delay_max = 1;
        knob_watchdog = 5000;
      end
      "cover_mix": begin
        knob_rnd_reqs = 60;
        knob_rnd_lines = 3;
        knob_rnd_max_out = 2;
        knob_rnd_gap_max = 2;
        knob_rnd_ru_pct = 40;
        knob_rnd_evict_pct = 30;
        knob_rnd_atomic_pct = 15;
        knob_rnd_upgrade_pct = 60;
        knob_rnd_store_pct = 20;
        knob_rnd_io_reqs = 60;
      end
      "cover_load": begin
        knob_rnd_reqs = 120;
        knob_rnd_lines = 96;
        knob_rnd_max_out = 8;
        knob_rnd_gap_max = 0;
        knob_rnd_reuse_pct = 40;
        knob_rnd_evict_pct = 25;
        knob_rnd_atomic_pct = 15;
        knob_rnd_upgrade_pct = 60;
        knob_rnd_store_pct = 20;
        knob_rnd_io_reqs = 150;
        knob_axi_fixed_lat = 250;
        knob_fab_snp_resp_delay = 40;
      end
      default: ;
    endcase
    return 1;
  endfunction

  task automatic run(string name, output string reason);
    reason = "";
    case (name)
      "cover_chain": t_chain(reason);
      "cover_unknown": t_unknown(reason);
      "cover_mix", "cover_load": t_random(reason);
      default: reason = $sformatf("unknown test %s", name);
    endcase
  endtask

  // Dispatch
  `WF_TB_DISPATCH(owns(tb_test_name))

endmodule
