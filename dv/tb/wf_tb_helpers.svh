// Helpers of the top-level test modules, included in each module body
//
// The includer imports wf_pkg and wf_tb_pkg and has a clk input, so the waits below run on its
// own clock port exactly as a local copy would.

  // Waits
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_idle();
    @(posedge clk);
    while (!tb_idle()) @(posedge clk);
  endtask

  // Requests
  // Issue one request and wait for it; returns the last done record of the agent and line
  task automatic do_req(int agent, req_opcode_e opcode, line_addr_t line_addr, output int idx);
    int first;
    first = req_log.size();
    push_req(agent, opcode, line_addr, tb_cycle);
    idx = -1;
    while (idx < 0) begin
      @(posedge clk);
      for (int i = first; i < req_log.size(); i++)
      if (req_log[i].agent == agent && req_log[i].line_addr == line_addr && req_log[i].done)
        idx = i;
    end
  endtask

  function automatic int last_rec(int agent, line_addr_t line_addr, req_opcode_e opcode,
                                  int first);
    for (int i = req_log.size() - 1; i >= first; i--)
    if (req_log[i].agent == agent && req_log[i].line_addr == line_addr &&
        req_log[i].opcode == opcode)
      return i;
    return -1;
  endfunction

  // Issue one request and wait until the latest record of that opcode is done
  task automatic run_req(int agent, req_opcode_e opcode, line_addr_t line_addr, output int idx);
    int first;
    first = req_log.size();
    push_req(agent, opcode, line_addr, tb_cycle);
    idx = -1;
    while (idx < 0 || !req_log[idx].done) begin
      @(posedge clk);
      idx = last_rec(agent, line_addr, opcode, first);
    end
  endtask

  task automatic store_now(int agent, line_addr_t line_addr);
    push_cmd(agent, CMD_STORE, line_addr, tb_cycle);
    while (agent_cmd_q[agent].size() != 0) @(posedge clk);
  endtask

  // Grants and copies
  function automatic void grant_check(int idx, bit cond, grant_state_e grant, int src, int ack_cnt,
                                      string what);
    tb_check(
        cond && req_log[idx].grant == grant && req_log[idx].data_src == src &&
             req_log[idx].ack_cnt == ack_cnt,
        $sformatf(
        "%s: agent %0d %s line %h got %s from %0d with %0d acks, expected %s from %0d with %0d",
        what,
        req_log[idx].agent,
        req_log[idx].opcode.name(),
        req_log[idx].line_addr,
        req_log[idx].grant.name(),
        req_log[idx].data_src,
        req_log[idx].ack_cnt,
        grant.name(),
        src,
        ack_cnt
        ));
  endfunction

  // A completed request against the decision table
  function automatic void expect_grant(int idx, grant_state_e grant, int src, int ack_cnt,
                                       string what);
    grant_check(idx, 1'b1, grant, src, ack_cnt, what);
  endfunction

  // The same for a record that may be missing or not yet done
  function automatic void expect_rec(int idx, grant_state_e grant, int src, int ack_cnt,
                                     string what);
    if (idx < 0) begin
      tb_error($sformatf("%s: request not found", what));
      return;
    end
    grant_check(idx, req_log[idx].done, grant, src, ack_cnt, what);
  endfunction

  function automatic void holding_check(int agent, line_addr_t line_addr, grant_state_e held,
                                        grant_state_e state, string what);
    tb_check(held == state, $sformatf("%s: agent %0d holds line %h %s, expected %s", what, agent,
                                      line_addr, held.name(), state.name()));
  endfunction

  // The agent's cached copy
  function automatic void expect_state(int agent, line_addr_t line_addr, grant_state_e state,
                                       string what);
    holding_check(agent, line_addr, state_of(agent, line_addr), state, what);
  endfunction

  // The copy snoops are served from, the victim buffer included
  function automatic void expect_copy(int agent, line_addr_t line_addr, grant_state_e state,
                                      string what);
    holding_check(agent, line_addr, copy_of(agent, line_addr), state, what);
  endfunction

  // Registers
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CONTROL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_INJECT = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;

  function automatic logic [APB_ADDR_W-1:0] reg_err(int cls, int word);
    return APB_ADDR_W'(12'h100 + 16 * cls + 4 * word);
  endfunction

  function automatic logic [APB_ADDR_W-1:0] reg_evt(int e);
    return APB_ADDR_W'(12'h200 + 4 * e);
  endfunction

  task automatic reg_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    bit err;
    tb_top.u_apb.apb_read(addr, data, err);
    tb_check(!err, $sformatf("apb: PSLVERR on read of %h", addr));
  endtask

  task automatic reg_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    bit err;
    tb_top.u_apb.apb_write(addr, data, err);
    tb_check(!err, $sformatf("apb: PSLVERR on write of %h", addr));
  endtask

  task automatic expect_reg(logic [APB_ADDR_W-1:0] addr, logic [31:0] expected, logic [31:0] mask,
                            string what);
    logic [31:0] data;
    reg_read(addr, data);
    tb_check((data & mask) == (expected & mask), $sformatf(
             "%s: register %h reads %h, expected %h under mask %h", what, addr, data, expected, mask
             ));
  endtask

  task automatic expect_count(err_class_e cls, int count, string what);
    expect_reg(reg_err(int'(cls), 3), 32'(count), 32'h0000_FFFF, $sformatf(
               "%s %s ERR_COUNT", what, cls.name()));
  endtask

  // One error log: VALID, OVERFLOW and agent, the address when it is defined, and the count
  task automatic expect_log(err_class_e cls, bit check_addr, line_addr_t line_addr, int agent,
                            int count, bit overflow, string what);
    addr_t pa;
    pa = {line_addr, {LINE_OFS_W{1'b0}}};
    expect_reg(reg_err(int'(cls), 2), {1'b1, overflow, 25'd0, 5'(agent)}, 32'hC000_001F, $sformatf(
               "%s %s ERR_INFO", what, cls.name()));
    if (check_addr) begin
      expect_reg(reg_err(int'(cls), 0), pa[31:0], '1, $sformatf("%s %s ERR_ADDR_LO", what, cls.name()
                 ));
      expect_reg(reg_err(int'(cls), 1), {16'd0, pa[47:32]}, '1, $sformatf(
                 "%s %s ERR_ADDR_HI", what, cls.name()));
    end
    expect_count(cls, count, what);
  endtask

  task automatic expect_err_log(err_class_e cls, line_addr_t line_addr, int agent, int count,
                                bit overflow, string what);
    expect_log(cls, 1'b1, line_addr, agent, count, overflow, what);
  endtask

  // An event counter, read without counting a check
  task automatic read_event_count(perf_event_e event_id, output logic [31:0] value);
    bit err;
    tb_top.u_apb.apb_read(reg_evt(int'(event_id)), value, err);
    if (err) tb_error("apb: PSLVERR on a read of EVT_COUNT");
  endtask

  // Targets
  // The worst latency of a target test against its limit: the MEASURE line, the check and the
  // reason the run reports
  function automatic void judge_latency(string name, string span, string event_name, longint worst,
                                        int limit, inout string reason);
    $display("MEASURE %s worst %0d cycles from %s (target %0d)", name, worst, span, limit);
    tb_check(worst <= limit, $sformatf("%s missed: %0d cycles", name, worst));
    if (worst > limit)
      reason = $sformatf("target missed: %s after %0d cycles, target %0d", event_name, worst, limit);
  endfunction

  // Settings
  // Fabric and memory back-pressure of the random tests with bp in their names
  function automatic void knobs_backpressure();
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
  endfunction

  // A fabric of one-cycle hops and a memory of fixed read latency, for the latency targets
  function automatic void knobs_fixed_latency(int axi_latency);
    knob_fab_delay_min = 1;
    knob_fab_delay_max = 1;
    knob_axi_lat_min   = axi_latency;
    knob_axi_lat_max   = axi_latency;
  endfunction
