// Top-level tests of the home slice
`include "wf_tb_dispatch.svh"

module wf_tb_tests
  import wf_pkg::*;
  import wf_tb_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  wf_tb_cases u_cases (
      .clk  (clk),
      .rst_n(rst_n)
  );

  wf_tb_race_tests u_races (
      .clk  (clk),
      .rst_n(rst_n)
  );

  wf_tb_tests_ext u_ext (
      .clk  (clk),
      .rst_n(rst_n)
  );

  wf_tb_stream_tests u_stream (
      .clk  (clk),
      .rst_n(rst_n)
  );

  wf_tb_md_tests u_md (
      .clk  (clk),
      .rst_n(rst_n)
  );

  wf_tb_cover_tests u_cover (
      .clk  (clk),
      .rst_n(rst_n)
  );

  wf_tb_io_order_tests u_io_order (
      .clk  (clk),
      .rst_n(rst_n)
  );

  localparam int HOME = int'(HOME_ID);
  localparam int MD_SWEEP_CYCLES = 64;

  `include "wf_tb_helpers.svh"

  // Helpers of these tests
  // The slice is ready once it has handed out its first COH credit since reset. We count the
  // pulses rather than look at the fabric's credits, because random agents queue requests from
  // reset on and can spend every credit in the cycle it arrives.
  task automatic wait_ready(output string reason);
    int waited;
    waited = 0;
    while (tb_top.u_fabric.req_crd_pulses[CLS_COH] == 0 && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 5000) reason = "no REQ credit within 5000 cycles of reset";
  endtask

  // Make agents 0..n-1 share a line (first gets E, the others are forwarded or read memory)
  task automatic make_sharers(line_addr_t line_addr, int first, int count);
    int idx;
    for (int a = first; a < first + count; a++) do_req(a, REQ_READ_SHARED, line_addr, idx);
  endtask

  // Registers
  function automatic logic [31:0] id_value();
    return {16'h5746, 7'd0, 1'(tb_variant_md), 4'd0, 4'(knob_slice)};
  endfunction

  task automatic expect_no_errors(string what, int skip = -1);
    for (int c = 0; c < NUM_ERR_CLS; c++) begin
      if (c == skip) continue;
      expect_reg(reg_err(c, 2), 32'd0, 32'h8000_0000, $sformatf("%s class %0d VALID", what, c));
      expect_reg(reg_err(c, 3), 32'd0, 32'h0000_FFFF, $sformatf("%s class %0d ERR_COUNT", what, c));
    end
  endtask

  // Directed tests, one per directory state and request
  task automatic t_rs_dir_i(output string reason);
    int idx;
    line_addr_t l;
    for (int i = 0; i < 4; i++) begin
      l = make_line(10 + i, 1);
      do_req(i * 5 % 16, REQ_READ_SHARED, l, idx);
      expect_grant(idx, GS_E, HOME, 0, "ReadShared to I");
      expect_state(i * 5 % 16, l, GS_E, "ReadShared to I");
    end
    reason = "";
  endtask

  task automatic t_ru_dir_i(output string reason);
    int idx;
    line_addr_t l;
    for (int i = 0; i < 4; i++) begin
      l = make_line(20 + i, 1);
      do_req(15 - i, REQ_READ_UNIQUE, l, idx);
      expect_grant(idx, GS_E, HOME, 0, "ReadUnique to I");
    end
    reason = "";
  endtask

  task automatic t_rs_dir_s(output string reason);
    int idx;
    line_addr_t l;
    l = make_line(30, 1);
    make_sharers(l, 0, 2);
    do_req(2, REQ_READ_SHARED, l, idx);
    expect_grant(idx, GS_S, HOME, 0, "ReadShared to S without requester");
    for (int a = 0; a < 3; a++) expect_state(a, l, GS_S, "ReadShared to S");
    do_req(9, REQ_READ_SHARED, l, idx);
    expect_grant(idx, GS_S, HOME, 0, "ReadShared to S, fourth sharer");
    reason = "";
  endtask

  task automatic t_rs_dir_s_self(output string reason);
    int idx;
    line_addr_t l;
    l = make_line(31, 1);
    make_sharers(l, 4, 3);
    // agent 5 forgets its copy without telling the home, so it is still listed
    push_cmd(5, CMD_DROP, l, tb_cycle);
    wait_cycles(2);
    do_req(5, REQ_READ_SHARED, l, idx);
    expect_grant(idx, GS_S, HOME, 0, "ReadShared to S with requester");
    for (int a = 4; a < 7; a++) expect_state(a, l, GS_S, "ReadShared to S with requester");
    reason = "";
  endtask

  task automatic t_ru_dir_s(output string reason);
    int idx;
    line_addr_t l;
    l = make_line(32, 1);
    make_sharers(l, 0, 3);
    do_req(3, REQ_READ_UNIQUE, l, idx);
    expect_grant(idx, GS_E, HOME, 3, "ReadUnique to S without requester");
    for (int a = 0; a < 3; a++) expect_state(a, l, GS_I, "ReadUnique to S invalidates");
    expect_state(3, l, GS_E, "ReadUnique to S");
    reason = "";
  endtask

  task automatic t_ru_dir_s_self(output string reason);
    int idx;
    line_addr_t l;
    l = make_line(33, 1);
    make_sharers(l, 8, 4);
    do_req(9, REQ_READ_UNIQUE, l, idx);
    expect_grant(idx, GS_E, HOME, 3, "ReadUnique to S with requester");
    expect_state(9, l, GS_E, "ReadUnique to S with requester");
    for (int a = 8; a < 12; a++)
      if (a != 9) expect_state(a, l, GS_I, "ReadUnique to S invalidates");
    reason = "";
  endtask

  task automatic t_rs_dir_e(bit dirty, output string reason);
    int idx;
    line_addr_t l;
    l = make_line(dirty ? 41 : 40, 1);
    do_req(1, REQ_READ_UNIQUE, l, idx);
    if (dirty) store_now(1, l);
    do_req(2, REQ_READ_SHARED, l, idx);
    expect_grant(idx, GS_S, 1, 0,
                 dirty ? "ReadShared to dirty owner" : "ReadShared to clean owner");
    expect_state(1, l, GS_S, "forwarding owner");
    expect_state(2, l, GS_S, "forwarded requester");
    // a third reader is served from memory, which must hold the written-back line
    do_req(3, REQ_READ_SHARED, l, idx);
    expect_grant(idx, GS_S, HOME, 0, "ReadShared after forward");
    reason = "";
  endtask

  task automatic t_ru_dir_e(bit dirty, output string reason);
    int idx;
    line_addr_t l;
    l = make_line(dirty ? 43 : 42, 1);
    do_req(6, REQ_READ_UNIQUE, l, idx);
    if (dirty) store_now(6, l);
    do_req(7, REQ_READ_UNIQUE, l, idx);
    expect_grant(idx, dirty ? GS_M : GS_E, 6, 0,
                 dirty ? "ReadUnique to dirty owner" : "ReadUnique to clean owner");
    expect_state(6, l, GS_I, "owner after FwdUnique");
    // ownership moves on along a chain of owners
    store_now(7, l);
    do_req(8, REQ_READ_UNIQUE, l, idx);
    expect_grant(idx, GS_M, 7, 0, "second FwdUnique");
    do_req(9, REQ_READ_SHARED, l, idx);
    expect_grant(idx, GS_S, 8, 0, "FwdShared after FwdUnique");
    reason = "";
  endtask

  task automatic t_read_own_e(output string reason);
    int idx;
    line_addr_t l;
    l = make_line(44, 1);
    do_req(3, REQ_READ_UNIQUE, l, idx);
    do_req(3, REQ_READ_SHARED, l, idx);
    expect_grant(idx, GS_E, HOME, 0, "ReadShared from the recorded owner");
    do_req(3, REQ_READ_UNIQUE, l, idx);
    expect_grant(idx, GS_E, HOME, 0, "ReadUnique from the recorded owner");
    wait_cycles(10);
    expect_err_log(ERR_PROTO, l, 3, 2, 1, "read from the owner");
    expect_no_errors("read from the owner", int'(ERR_PROTO));
    reason = "";
  endtask

  task automatic t_multicast(output string reason);
    int idx;
    line_addr_t l;
    // 15 sharers and a new owner
    l = make_line(50, 1);
    make_sharers(l, 1, 15);
    do_req(0, REQ_READ_UNIQUE, l, idx);
    expect_grant(idx, GS_E, HOME, 15, "ReadUnique to 15 sharers");
    for (int a = 1; a < 16; a++) expect_state(a, l, GS_I, "15 sharers invalidated");
    // all 16 share, one of them takes ownership
    l = make_line(51, 1);
    make_sharers(l, 0, 16);
    do_req(12, REQ_READ_UNIQUE, l, idx);
    expect_grant(idx, GS_E, HOME, 15, "ReadUnique from one of 16 sharers");
    // a dirty line read back by 7 sharers, then taken
    l = make_line(52, 1);
    do_req(4, REQ_READ_UNIQUE, l, idx);
    store_now(4, l);
    make_sharers(l, 5, 7);
    do_req(15, REQ_READ_UNIQUE, l, idx);
    expect_grant(idx, GS_E, HOME, 8, "ReadUnique to 8 sharers");
    reason = "";
  endtask

  // Many agents to one line at once; the home must serve them in arrival order
  task automatic t_chain_order(output string reason);
    line_addr_t l;
    int first;
    int order_errors;
    int served;
    l = make_line(60, 1);
    first = req_log.size();
    for (int round = 0; round < 6; round++) begin
      for (int a = 0; a < NUM_CACHE_AGENTS; a++) begin
        // The owner sits the round out, because a read from the recorded owner is a protocol
        // error that the home serves from memory, without the owner's dirty data
        if (state_of(a, l) inside {GS_E, GS_M}) continue;
        if (state_of(a, l) == GS_S || $urandom_range(1) == 0)
          push_req(a, REQ_READ_UNIQUE, l, tb_cycle);
        else if (state_of(a, l) == GS_I) push_req(a, REQ_READ_SHARED, l, tb_cycle);
      end
      wait_idle();
      for (int a = 0; a < NUM_CACHE_AGENTS; a++)
      if (state_of(a, l) inside {GS_E, GS_M}) store_now(a, l);
    end
    // arrival order at the REQ port against home service order
    order_errors = 0;
    served = -1;
    foreach (line_arrivals[l][i]) begin
      int r;
      r = line_arrivals[l][i];
      if (req_log[r].sends != 1) continue;
      tb_note_check();
      if (req_log[r].service_index <= served) order_errors++;
      served = req_log[r].service_index;
    end
    tb_check(order_errors == 0, $sformatf(
             "chain order: %0d requests served out of arrival order", order_errors));
    tb_check(req_log.size() - first > 40, "chain order: too few requests");
    expect_no_errors("chain order");
  endtask

  // Tracker exhaustion: retried requests are granted and then always accepted
  task automatic t_retry_grant(output string reason);
    int first;
    int retried;
    int max_retries;
    int peak;
    first = req_log.size();
    for (int a = 0; a < NUM_CACHE_AGENTS; a++)
      for (int i = 0; i < 10; i++)
        push_req(a, REQ_READ_SHARED, make_line(200 + a * 10 + i, 2), tb_cycle);
    peak = 0;
    while (!tb_idle()) begin
      int open;
      @(posedge clk);
      open = 0;
      for (int a = 0; a < NUM_CACHE_AGENTS; a++) open += agent_outstanding[a];
      if (open > peak) peak = open;
    end
    retried = 0;
    max_retries = 0;
    for (int i = first; i < req_log.size(); i++) begin
      if (req_log[i].retries > 0) retried++;
      if (req_log[i].retries > max_retries) max_retries = req_log[i].retries;
      tb_check(req_log[i].done && req_log[i].sends == req_log[i].retries + 1, $sformatf(
               "retry: agent %0d txn %0d sent %0d times after %0d retries",
               req_log[i].agent,
               req_log[i].txn,
               req_log[i].sends,
               req_log[i].retries
               ));
    end
    $display(
        "retry_grant: %0d requests, %0d retried, at most %0d retries each, %0d in flight at peak",
        req_log.size() - first, retried, max_retries, peak);
    tb_check(peak > int'(POOL_SHARED_SIZE), $sformatf(
             "retry: only %0d requests were in flight, the pool was not exhausted", peak));
    tb_check(retried > 0, "retry: no request was retried with the tracker exhausted");
    tb_check(max_retries <= 1, $sformatf("retry: a request was retried %0d times", max_retries));
    reason = "";
  endtask

  // One outbound channel without credits while the others flow
  function automatic bit needs_held(int chan, int i, line_addr_t owned);
    case (chan)
      0: return req_log[i].line_addr == owned && req_log[i].agent == 1;
      1: return slice_of(req_log[i].line_addr) != slice_id_t'(knob_slice);
      default: return req_log[i].line_addr != owned;
    endcase
  endfunction

  task automatic t_credit_zero(int chan, output string reason);
    int idx;
    int first;
    longint hold_end;
    line_addr_t owned;
    owned  = make_line(70, 1);
    reason = "";
    if (chan == 2) begin
      // ownership is set up first, then the data channel stops and the
      // home spends what it still holds on two reads
      do_req(0, REQ_READ_UNIQUE, owned, idx);
      store_now(0, owned);
      knob_fab_hold_chan  = chan;
      knob_fab_hold_start = int'(tb_cycle - tb_top.u_fabric.rst_release) + 2;
      knob_fab_hold_len   = 3000;
      for (int i = 0; i < 8 && tb_top.u_fabric.out_held[2] != 0; i++) begin
        push_req(14 + i % 2, REQ_READ_SHARED, make_line(71 + i, 1), tb_cycle);
        wait_cycles(60);
      end
      tb_check(tb_top.u_fabric.out_held[2] == 0, $sformatf(
               "credit hold: the home still holds %0d DAT credits", tb_top.u_fabric.out_held[2]));
    end
    hold_end = tb_top.u_fabric.rst_release + knob_fab_hold_start + knob_fab_hold_len;
    first = req_log.size();
    case (chan)
      0: begin
        do_req(0, REQ_READ_UNIQUE, owned, idx);
        push_req(1, REQ_READ_SHARED, owned, tb_cycle);
        for (int a = 2; a < 16; a++) push_req(a, REQ_READ_SHARED, make_line(300 + a, 1), tb_cycle);
      end
      1: begin
        push_req(1, REQ_READ_SHARED, make_line(71, 1, (knob_slice + 1) % 16), tb_cycle);
        for (int a = 2; a < 16; a++) push_req(a, REQ_READ_UNIQUE, make_line(320 + a, 1), tb_cycle);
      end
      default: begin
        push_req(1, REQ_READ_UNIQUE, owned, tb_cycle);
        for (int a = 2; a < 14; a++) push_req(a, REQ_READ_SHARED, make_line(340 + a, 1), tb_cycle);
      end
    endcase
    while (tb_cycle < hold_end - 200) @(posedge clk);
    // what needs the held channel waits, the rest has completed
    for (int i = first; i < req_log.size(); i++) begin
      if (chan == 0 && req_log[i].agent == 0) continue;
      tb_check(req_log[i].done != needs_held(chan, i, owned), $sformatf(
               "credit hold on channel %0d: agent %0d line %h %s during the hold",
               chan,
               req_log[i].agent,
               req_log[i].line_addr,
               req_log[i].done ? "completed" : "did not complete"
               ));
    end
    wait_idle();
    for (int i = first; i < req_log.size(); i++)
      if (needs_held(chan, i, owned))
        tb_check(req_log[i].complete_cycle >= hold_end, $sformatf(
                 "credit hold on channel %0d: agent %0d completed at %0d before credits came at %0d",
                 chan,
                 req_log[i].agent,
                 req_log[i].complete_cycle,
                 hold_end
                 ));
    knob_fab_hold_chan = -1;
  endtask

  task automatic t_wrong_slice(output string reason);
    int idx;
    line_addr_t l;
    for (int s = 0; s < 16; s++) begin
      if (s == knob_slice) continue;
      l = make_line(80 + s, 1, s);
      do_req(s, REQ_READ_SHARED, l, idx);
      tb_check(req_log[idx].data_src == -2, $sformatf(
               "wrong slice %0d: not answered with RSP_ERR", s));
      expect_state(s, l, GS_I, "wrong slice");
    end
    // the slice goes on serving its own lines
    do_req(0, REQ_READ_SHARED, make_line(80, 1), idx);
    expect_grant(idx, GS_E, HOME, 0, "ReadShared after wrong slice");
    tb_check(tb_top.u_fabric.rsp_err_count == 15, $sformatf(
             "wrong slice: %0d RSP_ERR for 15 requests", tb_top.u_fabric.rsp_err_count));
    // the first one is logged, the others overflow and count
    wait_cycles(10);
    expect_err_log(ERR_SLICE, make_line(80, 1, knob_slice == 0 ? 1 : 0), knob_slice == 0 ? 1 : 0,
                   15, 1, "wrong slice");
    expect_no_errors("wrong slice", int'(ERR_SLICE));
    expect_reg(REG_IRQ_STATUS, 32'h1, 32'hFF, "wrong slice IRQ_STATUS");
    tb_check(!tb_top.home_irq, "wrong slice: interrupt without its enable");
    reg_write(REG_IRQ_ENABLE, 32'h1);
    wait_cycles(2);
    tb_check(tb_top.home_irq, "wrong slice: no interrupt with its enable set");
    reg_write(REG_IRQ_STATUS, 32'h1);
    wait_cycles(2);
    tb_check(!tb_top.home_irq, "wrong slice: interrupt stays after the log was cleared");
    expect_reg(reg_err(int'(ERR_SLICE), 2), 32'd0, 32'hC000_0000, "wrong slice cleared ERR_INFO");
    expect_reg(reg_err(int'(ERR_SLICE), 3), 32'd15, 32'hFFFF, "wrong slice count after clear");
    reg_write(reg_err(int'(ERR_SLICE), 3), 32'd0);
    expect_reg(reg_err(int'(ERR_SLICE), 3), 32'd0, 32'hFFFF, "wrong slice count cleared");
    reg_write(REG_IRQ_ENABLE, 32'h0);
    reason = "";
  endtask

  // Opcodes their source may not send are refused
  task automatic t_bad_opcode(output string reason);
    int idx;
    line_addr_t l;
    reason = "";
    l = make_line(140, 1);
    do_req(4, REQ_IO_READ, l, idx);
    tb_check(req_log[idx].data_src == -2, "bad opcode: IO_READ from a caching agent not refused");
    do_req(IO_AGENT_BASE, REQ_READ_SHARED, l, idx);
    tb_check(req_log[idx].data_src == -2, "bad opcode: ReadShared from an I/O agent not refused");
    do_req(IO_AGENT_BASE + 1, REQ_VICTIM_CLEAN, l, idx);
    tb_check(req_log[idx].data_src == -2, "bad opcode: Victim from an I/O agent not refused");
    tb_check(tb_top.u_fabric.rsp_err_count == 3, $sformatf(
             "bad opcode: %0d RSP_ERR for 3 requests", tb_top.u_fabric.rsp_err_count));
    wait_cycles(10);
    expect_reg(reg_err(int'(ERR_PROTO), 2), {2'b11, 25'd0, 5'd4}, 32'hC000_001F,
               "bad opcode ERR_INFO");
    expect_reg(reg_err(int'(ERR_PROTO), 3), 32'd3, 32'hFFFF, "bad opcode ERR_COUNT");
    expect_no_errors("bad opcode", int'(ERR_PROTO));
    // the line is still served normally
    do_req(5, REQ_READ_SHARED, l, idx);
    expect_grant(idx, GS_E, HOME, 0, "ReadShared after refused requests");
  endtask

  // Random traffic
  task automatic t_random(output string reason);
    wait_cycles(10);
    while (!tb_idle() || tb_completions == 0) @(posedge clk);
    reason = "";
  endtask

  task automatic t_reset_mid(output string reason);
    int done_before;
    wait_cycles(1500 + $urandom_range(500));
    done_before = tb_completions;
    tb_check(tb_completions > 20, "reset: too little traffic before the reset");
    $display("reset_mid: reset at cycle %0d with %0d requests outstanding", tb_cycle,
             outstanding_total());
    tb_top.apply_reset(5 + $urandom_range(20));
    wait_ready(reason);
    if (reason != "") return;
    // the agents start their random traffic again from empty caches
    wait_cycles(10);
    while (!tb_idle()) @(posedge clk);
    tb_check(tb_completions > done_before + 20, "reset: too little traffic after the reset");
  endtask

  // Ports used in the first cycle after reset ends
  task automatic t_first_cycle(output string reason);
    logic [APB_DATA_W-1:0] rdata;
    bit err;
    int idx;
    longint release_cycle;
    line_addr_t l;
    reason = "";
    for (int round = 0; round < 2; round++) begin
      // an APB access in the first cycle and requests waiting at the fabric
      tb_top.apply_reset(7, 0);
      tb_top.u_fabric.req_crd_first_cycle = -1;
      l = make_line(90 + round, 1);
      for (int a = 0; a < 16; a++) push_req(a, REQ_READ_SHARED, l, tb_cycle);
      for (int a = 0; a < 4; a++)
      push_req(a, REQ_READ_SHARED, make_line(93 + a, 1, (knob_slice + 1) % 16), tb_cycle);
      // the slice leaves reset on the second edge; set up a read in the cycle after it
      @(posedge clk);
      @(posedge clk);
      release_cycle = tb_cycle + 1;
      tb_top.u_apb.apb_read(REG_ID, rdata, err);
      tb_check(!err && rdata == id_value() && tb_top.u_apb.last_wait == 1, $sformatf(
               "first cycle: APB read of ID gave %h, error %0d, after %0d access cycles",
               rdata,
               err,
               tb_top.u_apb.last_wait
               ));
      if (tb_variant_md != 0) reg_write(REG_CONTROL, 32'h1);
      tb_check(tb_top.u_fabric.rst_release == release_cycle, $sformatf(
               "first cycle: fabric counted cycle %0d as the first out of reset, not %0d",
               tb_top.u_fabric.rst_release,
               release_cycle
               ));
      wait_idle();
      // inbound RSP and DAT credits come at once, without waiting for the sweep
      tb_check(
          tb_top.u_fabric.rsp_crd_full_cycle >= 0 &&
               tb_top.u_fabric.rsp_crd_full_cycle < release_cycle + RSP_IN_DEPTH + 4 &&
               tb_top.u_fabric.dat_crd_full_cycle >= 0 &&
               tb_top.u_fabric.dat_crd_full_cycle < release_cycle + DAT_IN_DEPTH + 4,
          $sformatf(
          "first cycle: inbound RSP credits complete %0d and DAT credits %0d cycles after reset",
          tb_top.u_fabric.rsp_crd_full_cycle - release_cycle,
          tb_top.u_fabric.dat_crd_full_cycle - release_cycle
          ));
      if (tb_variant_md == 0)
        tb_check(tb_top.u_fabric.req_crd_first_cycle >= release_cycle + DIR_INIT_CYCLES, $sformatf(
                 "first cycle: REQ credit %0d cycles after reset, before the directory sweep ended",
                 tb_top.u_fabric.req_crd_first_cycle - release_cycle
                 ));
      else
        // MD_ENABLE was set a few cycles after reset, so the 64-cycle sweep decides
        tb_check(
            tb_top.u_fabric.req_crd_first_cycle >= release_cycle + MD_SWEEP_CYCLES &&
                 tb_top.u_fabric.req_crd_first_cycle <= release_cycle + MD_SWEEP_CYCLES + 16,
            $sformatf(
            "first cycle: REQ credit %0d cycles after reset, expected just after the %0d-cycle MD sweep",
            tb_top.u_fabric.req_crd_first_cycle - release_cycle,
            MD_SWEEP_CYCLES
            ));
      // 15 invalidations need every SNP credit, including the one given in the first cycle
      do_req(round * 5, REQ_READ_UNIQUE, l, idx);
      expect_grant(idx, GS_E, HOME, 15, "first cycle: ReadUnique to 16 sharers");
      for (int c = 0; c < 3; c++)
      tb_check(tb_top.u_fabric.out_max_inflight[c] == tb_top.u_fabric.out_depth[c], $sformatf(
               "first cycle: at most %0d of %0d credits of outbound channel %0d were used, a credit given at reset was lost",
               tb_top.u_fabric.out_max_inflight[c],
               tb_top.u_fabric.out_depth[c],
               c
               ));
    end
    do_req(0, REQ_READ_SHARED, make_line(92, 1), idx);
    expect_grant(idx, GS_E, HOME, 0, "after two resets");
  endtask

  // Targets
  task automatic t_target_ar_latency(output string reason);
    int idx;
    longint worst;
    longint lat;
    line_addr_t l;
    worst = 0;
    for (int i = 0; i < 16; i++) begin
      l = make_line(400 + i * 3, 4);
      do_req(i, (i % 2 == 1) ? REQ_READ_UNIQUE : REQ_READ_SHARED, l, idx);
      if (!tb_top.u_mem.first_ar_cycle.exists(l)) begin
        tb_error($sformatf("target_ar_latency: no AXI read for line %h", l));
        continue;
      end
      lat = tb_top.u_mem.first_ar_cycle[l] - req_log[idx].first_send_cycle;
      if (lat > worst) worst = lat;
      wait_cycles(5);
    end
    judge_latency("target_ar_latency", "REQ to ARVALID", "AR", worst, 3, reason);
  endtask

  task automatic t_target_fwd_latency(output string reason);
    int idx;
    longint worst;
    longint lat;
    line_addr_t l;
    worst = 0;
    for (int i = 0; i < 8; i++) begin
      l = make_line(420 + i * 3, 4);
      do_req(i, REQ_READ_UNIQUE, l, idx);
      store_now(i, l);
      wait_cycles(10);
      do_req(15 - i, (i % 2 == 1) ? REQ_READ_UNIQUE : REQ_READ_SHARED, l, idx);
      if (req_log[idx].service_cycle < 0) begin
        tb_error($sformatf("target_fwd_latency: no forward for line %h", l));
        continue;
      end
      lat = req_log[idx].service_cycle - req_log[idx].first_send_cycle;
      if (lat > worst) worst = lat;
      wait_cycles(5);
    end
    judge_latency("target_fwd_latency", "REQ to forward", "forward", worst, 6, reason);
  endtask

  task automatic t_target_dat_busy(output string reason);
    longint first_dat;
    longint busy;
    int window;
    int in_flight_min;
    real ratio;
    window = 3000;
    first_dat = -1;
    while (first_dat < 0) begin
      @(posedge clk);
      if (tb_top.home_fab_dat_valid) first_dat = tb_cycle;
    end
    wait_cycles(300);
    busy = 0;
    in_flight_min = 1000;
    for (int c = 0; c < window; c++) begin
      @(posedge clk);
      if (tb_top.home_fab_dat_valid) busy++;
      if (tb_top.u_mem.reads_open + tb_top.u_mem.reads.size() < in_flight_min)
        in_flight_min = tb_top.u_mem.reads_open;
    end
    ratio = 100.0 * real'(busy) / real'(window);
    $display(
        "MEASURE target_dat_busy %0.1f%% of %0d cycles with DAT valid (target 95%%), reads open at least %0d, at most %0d",
        ratio, window, in_flight_min, tb_top.u_mem.reads_open_max);
    tb_check(ratio >= 95.0, $sformatf("target_dat_busy missed: %0.1f%%", ratio));
    if (ratio < 95.0) reason = $sformatf("target missed: DAT busy %0.1f%%, target 95%%", ratio);
    while (!tb_idle()) @(posedge clk);
  endtask

  task automatic t_target_contention(bit exhaust, output string reason);
    int first;
    int worst_services;
    int worst_retries;
    int retried;
    int worst_from_first;
    int n;
    int contended;
    int scanned;
    int fresh;
    first = req_log.size();
    worst_from_first = 0;

    // I/O reads of fresh lines fill the shared entries until the last ReadUnique has been issued
    // (counting those issued before the test began). Memory answers them after 300 cycles
    // through the 64 read slots, so they free their entries in bursts, and the owner's answer to
    // each FWD_UNIQUE takes 40 cycles more in the fabric, so the ReadUniques ahead in the chain
    // free theirs more than RETRY_HOLD cycles apart. A ReadUnique at the head of the COH queue is
    // then often retried and later granted. The I/O reads wait in the IO queue, where they hold
    // up no ReadUnique, and are retried at once.
    if (exhaust) begin
      contended = 0;
      scanned = 0;
      fresh = 0;
      while (contended < knob_rnd_reqs * knob_rnd_agents) begin
        for (; scanned < req_log.size(); scanned++)
        if (req_log[scanned].opcode == REQ_READ_UNIQUE) contended++;
        for (int a = IO_AGENT_BASE; a < IO_AGENT_BASE + NUM_IO_AGENTS; a++)
        if (agent_outstanding[a] + agent_cmd_q[a].size() < POOL_SHARED_SIZE / NUM_IO_AGENTS) begin
          u_ext.push_io(a, REQ_IO_READ, make_line(fresh % SF_SETS, 5 + fresh / SF_SETS));
          fresh++;
        end
        @(posedge clk);
      end
    end
    wait_cycles(10);
    while (!tb_idle()) @(posedge clk);
    if (exhaust)
      $display("MEASURE target_contention %0d I/O reads beside, %0d RETRY_ACK and %0d CREDIT_GRANT",
               fresh, tb_top.u_fabric.retry_ack_count, tb_top.u_fabric.credit_grant_count);
    worst_services = 0;
    worst_retries = 0;
    retried = 0;
    n = 0;
    for (int i = first; i < req_log.size(); i++) begin
      int services;
      if (req_log[i].opcode != REQ_READ_UNIQUE) continue;
      n++;
      // with a full tracker an agent may spend its grants on older retried reads first, so
      // the chain bound holds from the send that was accepted (the last one)
      services = req_log[i].service_index + 1 -
          (exhaust ? req_log[i].services_at_accept : req_log[i].services_at_send);
      if (req_log[i].service_index + 1 - req_log[i].services_at_send > worst_from_first)
        worst_from_first = req_log[i].service_index + 1 - req_log[i].services_at_send;
      if (services > worst_services) worst_services = services;
      if (req_log[i].retries > worst_retries) worst_retries = req_log[i].retries;
      if (req_log[i].retries > 0) retried++;
      tb_check(req_log[i].service_index >= 0, "target_contention: request without a home service");
    end
    $display(
        "MEASURE target_contention %0d requests, worst %0d services to complete (target 16), worst %0d retries (target 1), %0d retried, worst %0d services from the first send",
        n, worst_services, worst_retries, retried, worst_from_first);
    if (exhaust)
      tb_check(retried * 4 >= n, $sformatf(
               "target_contention: only %0d of %0d contended requests met a full tracker", retried,
               n));
    tb_check(n >= 100, "target_contention: too few requests");
    tb_check(worst_services <= 16 && worst_retries <= 1, "target_contention missed");
    if (worst_services > 16 || worst_retries > 1)
      reason = $sformatf("target missed: %0d services, %0d retries", worst_services, worst_retries);
  endtask

  task automatic t_axi_read_error(output string reason);
    int idx;
    longint invwb_before;
    line_addr_t l;
    line_addr_t hit_line;
    logic [31:0] info;
    l = make_line(110, 1);
    hit_line = make_line(112, 1);
    tb_top.u_mem.rerr_lines[l] = 1;
    if (tb_variant_md == 0) expect_poison[l] = 1;
    invwb_before = tb_top.u_fabric.invwb_count;
    do_req(2, REQ_READ_SHARED, l, idx);
    if (tb_variant_md == 0) begin
      tb_check(req_log[idx].poison, "read error: data not poisoned");
    end else begin
      // MD: the read supplied the line's state, so its holders are unknown. Every caching agent
      // is asked, and the line is read again after the last answer.
      wait_cycles(10);
      tb_check(tb_top.u_fabric.invwb_count - invwb_before == NUM_CACHE_AGENTS, $sformatf(
               "read error on the state-supplying read: %0d INV_WB, expected %0d",
               tb_top.u_fabric.invwb_count - invwb_before,
               NUM_CACHE_AGENTS
               ));
      expect_grant(idx, GS_E, HOME, 0, "read error on the state-supplying read");
      tb_check(!req_log[idx].poison, "read error on the state-supplying read: data poisoned");

      // a directory-cache hit takes its state from the cache, so the read carries data only
      do_req(4, REQ_READ_SHARED, hit_line, idx);
      do_req(5, REQ_READ_SHARED, hit_line, idx);
      tb_top.u_mem.rerr_lines[hit_line] = 1;
      expect_poison[hit_line] = 1;
      invwb_before = tb_top.u_fabric.invwb_count;
      do_req(6, REQ_READ_SHARED, hit_line, idx);
      expect_grant(idx, GS_S, HOME, 0, "read error on a directory-cache hit");
      tb_check(req_log[idx].poison, "read error on a directory-cache hit: data not poisoned");
      tb_check(tb_top.u_fabric.invwb_count == invwb_before,
               "read error on a directory-cache hit: INV_WB sent");
    end
    // a clean line afterwards is not poisoned
    do_req(2, REQ_READ_SHARED, make_line(111, 1), idx);
    tb_check(!req_log[idx].poison, "read error: poison on the next line");
    wait_cycles(10);
    if (tb_variant_md == 0) begin
      expect_err_log(ERR_AXI_RD, l, 31, 1, 0, "read error");
      expect_no_errors("read error", int'(ERR_AXI_RD));
    end else begin
      expect_err_log(ERR_AXI_RD, l, 31, 2, 1, "read error");
      expect_reg(reg_err(int'(ERR_META), 2), 32'h8000_0000, 32'hC000_0000, "read error ERR_META");
      reg_read(reg_err(int'(ERR_META), 2), info);
      tb_check(info[4:0] == 5'd2 || info[4:0] == 5'd31, $sformatf(
               "read error: ERR_META names agent %0d", info[4:0]));
      expect_reg(reg_err(int'(ERR_META), 0), {l[25:0], 6'd0}, '1, "read error ERR_META address");
      expect_reg(reg_err(int'(ERR_META), 3), 32'd1, 32'hFFFF, "read error ERR_META count");
      for (int c = 0; c < NUM_ERR_CLS; c++) begin
        if (c == int'(ERR_AXI_RD) || c == int'(ERR_META)) continue;
        expect_reg(reg_err(c, 3), 32'd0, 32'hFFFF, $sformatf("read error class %0d count", c));
      end
    end
    reason = "";
  endtask

  // Registers and event counters against what was seen at the ports
  task automatic t_registers(output string reason);
    logic [31:0] data;
    bit err;
    int idx;
    reason = "";
    expect_reg(REG_ID, id_value(), '1, "ID");
    expect_reg(REG_CONTROL, 32'(tb_variant_md), '1, "CONTROL");
    if (tb_variant_md == 0) begin
      reg_write(REG_CONTROL, 32'd1);
      expect_reg(REG_CONTROL, 32'd0, '1, "CONTROL.MD_ENABLE in SF");
    end
    expect_reg(REG_STATUS, 32'h3, 32'h0000_FF03, "STATUS when idle");
    expect_reg(REG_INJECT, 32'd0, '1, "INJECT");
    reg_write(REG_IRQ_ENABLE, 32'hA5);
    expect_reg(REG_IRQ_ENABLE, 32'hA5, '1, "IRQ_ENABLE");
    reg_write(REG_IRQ_ENABLE, 32'h0);
    reg_write(REG_ID, 32'hFFFF_FFFF);
    expect_reg(REG_ID, id_value(), '1, "ID after a write");
    tb_top.u_apb.apb_read(12'h020, data, err);
    tb_check(err, "apb: no PSLVERR outside the map");
    tb_top.u_apb.apb_write(12'h006, 32'h1, err);
    tb_check(err, "apb: no PSLVERR on an unaligned offset");
    tb_top.u_apb.apb_read(12'h301, data, err);
    tb_check(err, "apb: no PSLVERR on an unaligned offset outside the map");
    expect_no_errors("after reset");

    // traffic with forwards, invalidations and writebacks
    for (int i = 0; i < 8; i++) begin
      do_req(i, REQ_READ_UNIQUE, make_line(120 + i, 1), idx);
      store_now(i, make_line(120 + i, 1));
      do_req(i + 8, REQ_READ_SHARED, make_line(120 + i, 1), idx);
      do_req((i + 3) % 16, REQ_READ_SHARED, make_line(120 + i, 1), idx);
      do_req((i + 5) % 16, REQ_READ_UNIQUE, make_line(120 + i, 1), idx);
    end
    wait_idle();
    tb_top.wait_axi_quiet();
    expect_reg(reg_evt(int'(PERF_REQ_ACCEPT)),
               32'(tb_top.u_fabric.req_sent_count -
               tb_top.u_fabric.retry_ack_count - tb_top.u_fabric.rsp_err_count),
               '1, "REQ_ACCEPT");
    expect_reg(reg_evt(int'(PERF_REQ_RETRY)), 32'(tb_top.u_fabric.retry_ack_count), '1,
               "REQ_RETRY");
    expect_reg(reg_evt(int'(PERF_CREDIT_GRANT)), 32'(tb_top.u_fabric.credit_grant_count), '1,
               "CREDIT_GRANT");
    expect_reg(reg_evt(int'(PERF_SNP_FWD)), 32'(tb_top.u_fabric.fwd_count), '1, "SNP_FWD");
    expect_reg(reg_evt(int'(PERF_SNP_INV)),
               32'(tb_top.u_fabric.inv_count + tb_top.u_fabric.invwb_count), '1, "SNP_INV");
    expect_reg(reg_evt(int'(PERF_MEM_READ)), 32'(tb_top.u_mem.ar_count), '1, "MEM_READ");
    expect_reg(reg_evt(int'(PERF_MEM_WRITE)), 32'(tb_top.u_mem.aw_count), '1, "MEM_WRITE");
    $display("registers: %0d requests, %0d forwards, %0d invalidations, %0d reads, %0d writes",
             tb_top.u_fabric.req_sent_count, tb_top.u_fabric.fwd_count, tb_top.u_fabric.inv_count,
             tb_top.u_mem.ar_count, tb_top.u_mem.aw_count);
    tb_check(
        tb_top.u_fabric.fwd_count >= 8 && tb_top.u_fabric.inv_count >= 8 &&
             tb_top.u_mem.aw_count >= 8,
        "registers: traffic had too few forwards, invalidations or writes");
    reg_write(reg_evt(int'(PERF_REQ_ACCEPT)), 32'd0);
    expect_reg(reg_evt(int'(PERF_REQ_ACCEPT)), 32'd0, '1, "REQ_ACCEPT after clearing");
    expect_reg(REG_STATUS, 32'h3, 32'h0000_FF03, "STATUS after traffic");
    expect_no_errors("after traffic");
  endtask

  // Directory errors injected through INJECT
  task automatic t_dir_error(bit double_bit, output string reason);
    int idx;
    longint invwb_before;
    line_addr_t l;
    line_addr_t l2;
    reason = "";
    l = make_line(130, 1);
    l2 = make_line(130, 2);
    reg_write(REG_INJECT, double_bit ? 32'h2 : 32'h1);
    do_req(1, REQ_READ_UNIQUE, l, idx);
    store_now(1, l);
    invwb_before = tb_top.u_fabric.invwb_count;
    do_req(2, REQ_READ_SHARED, l, idx);
    wait_cycles(10);
    if (!double_bit) begin
      // corrected: the lookup still finds the dirty owner
      expect_grant(idx, GS_S, 1, 0, "ReadShared over a corrected entry");
      expect_err_log(ERR_DIR_CE, l, 2, 1, 0, "single-bit directory error");
      do_req(3, REQ_READ_SHARED, l, idx);
      expect_grant(idx, GS_S, HOME, 0, "ReadShared after the entry was rewritten");
      wait_cycles(10);
      expect_reg(reg_err(int'(ERR_DIR_CE), 3), 32'd1, 32'hFFFF, "single-bit error counted once");
      expect_no_errors("single-bit directory error", int'(ERR_DIR_CE));
    end else begin
      // holders unknown: every caching agent is asked to write back
      tb_check(tb_top.u_fabric.invwb_count - invwb_before == NUM_CACHE_AGENTS, $sformatf(
               "double-bit error: %0d INV_WB sent, expected one to each caching agent",
               tb_top.u_fabric.invwb_count - invwb_before
               ));
      tb_check(req_log[idx].grant inside {GS_S, GS_E} && req_log[idx].data_src == HOME,
               "double-bit error: requester not served by the home");
      expect_state(1, l, GS_I, "owner after the broadcast");
      expect_err_log(ERR_DIR_UE, l, 2, 1, 0, "double-bit directory error");
      // a later miss in the degraded SF set broadcasts again (the MD set index is not
      // part of the interface, so MD stops here)
      if (tb_variant_md == 0) begin
        invwb_before = tb_top.u_fabric.invwb_count;
        do_req(4, REQ_READ_SHARED, l2, idx);
        tb_check(tb_top.u_fabric.invwb_count - invwb_before == NUM_CACHE_AGENTS, $sformatf(
                 "degraded set: %0d INV_WB sent for a later miss",
                 tb_top.u_fabric.invwb_count - invwb_before
                 ));
      end
    end
  endtask

  // A name may carry a suffix after a double underscore to tell seeds apart
  function automatic string base_name(string name);
    for (int i = 1; i + 1 < name.len(); i++)
    if (name[i] == "_" && name[i+1] == "_") return name.substr(0, i - 1);
    return name;
  endfunction

  // Test settings
  function automatic bit configure(string full_name);
    string name;
    name = base_name(full_name);
    case (name)
      "rs_dir_i", "ru_dir_i", "rs_dir_s", "rs_dir_s_self", "ru_dir_s", "ru_dir_s_self",
      "rs_dir_e_clean", "rs_dir_e_dirty", "ru_dir_e_clean", "ru_dir_e_dirty", "read_own_e",
      "multicast_inv", "wrong_slice", "axi_read_error", "registers", "dir_single_bit_error", "bad_opcode",
      "dir_double_bit_error":
      ;
      "chain_order": begin
        knob_fab_delay_max = 3;
      end
      "retry_grant": begin
        knob_axi_fixed_lat = 600;
        knob_fab_delay_max = 2;
        knob_watchdog = 5000;
      end
      "credit_zero_snp", "credit_zero_rsp": begin
        knob_fab_hold_chan  = (name == "credit_zero_snp") ? 0 : 1;
        knob_fab_hold_start = 0;
        knob_fab_hold_len   = 3000;
      end
      "credit_zero_dat": knob_fab_dat_depth = 4;
      "random_small", "random_bp", "random_init", "reset_mid", "random_upgrade", "random_victim",
      "random_atomic", "random_io", "random_all", "random_caching": begin
        knob_rnd_reqs = 60;
        knob_rnd_lines = 12;
        knob_rnd_store_pct = 10;
        knob_rnd_max_out = 3;
        if (name == "random_bp") begin
          knob_rnd_lines = 24;
          knobs_backpressure();
        end
        if (name == "random_init") knob_mem_init = 1;
        if (name == "reset_mid") knob_chk_reset_edge = 1;
        if (name inside {"random_upgrade", "random_all"}) knob_en_upgrade = 1;
        if (name inside {"random_victim", "random_all"}) begin
          knob_en_victim = 1;
          knob_rnd_evict_pct = 20;
        end
        if (name inside {"random_atomic", "random_all"}) begin
          knob_en_atomic = 1;
          knob_rnd_atomic_pct = 20;
        end
        if (name inside {"random_io", "random_all"}) begin
          knob_en_io = 1;
          knob_rnd_io_reqs = 40;
        end
        if (name == "reset_mid") knob_rnd_reqs = 200;
        u_races.tune_random(name);
      end
      "first_cycle": begin
        knob_chk_reset_edge = 1;
        knob_fab_crd_start  = 0;
        knob_fab_delay_min  = 6;
        knob_fab_delay_max  = 12;
        knob_fab_snp_depth  = 2;
        knob_fab_rsp_depth  = 2;
        knob_fab_dat_depth  = 2;
      end
      "target_ar_latency", "target_fwd_latency": knobs_fixed_latency(10);
      "target_dat_busy": begin
        knob_fab_delay_min = 1;
        knob_fab_delay_max = 1;
        knob_fab_dat_depth = 63;
        knob_fab_snp_depth = 16;
        knob_axi_fixed_lat = 100;
        knob_rnd_reqs = 160;
        knob_rnd_fresh = 1;
        knob_rnd_ru_pct = 0;
        knob_rnd_max_out = 4;
        knob_rnd_gap_max = 0;
      end
      "target_contention", "target_contention_retry": begin
        if (name == "target_contention_retry") begin
          knob_axi_fixed_lat = 300;
          knob_fab_snp_resp_delay = 40;
          knob_watchdog = 5000;
        end
        knob_rnd_reqs = 12;
        knob_rnd_lines = 1;
        knob_rnd_ru_pct = 100;
        knob_rnd_store_pct = 0;
        knob_rnd_max_out = 1;
        knob_rnd_gap_max = 0;
        knob_fab_delay_max = 4;
      end
      default: begin
        if (u_md.configure(name)) return 1;
        if (u_cover.configure(name)) return 1;
        if (u_races.configure(name)) return 1;
        if (u_stream.configure(name)) return 1;
        if (u_io_order.configure(name)) return 1;
        if (name.len() > 5 && name.substr(0, 4) == "case_") begin
          // cases run with every caching request type the slice builds
          knob_en_upgrade = 1;
          knob_en_victim  = 1;
          return 1;
        end
        if (u_ext.configure(name)) return 1;
        return u_ext.u_ras.configure(name);
      end
    endcase
    return 1;
  endfunction

  function automatic bit owns(string name);
    return name inside {"rs_dir_i", "ru_dir_i", "rs_dir_s", "rs_dir_s_self", "ru_dir_s",
                        "ru_dir_s_self", "rs_dir_e_clean", "rs_dir_e_dirty", "ru_dir_e_clean",
                        "ru_dir_e_dirty", "read_own_e", "multicast_inv", "chain_order",
                        "retry_grant", "credit_zero_snp", "credit_zero_rsp", "credit_zero_dat",
                        "wrong_slice", "random_small", "random_bp", "random_init", "random_atomic",
                        "random_io", "random_all", "random_upgrade", "random_victim",
                        "random_caching", "reset_mid", "first_cycle", "axi_read_error",
                        "target_ar_latency", "target_fwd_latency", "target_dat_busy",
                        "target_contention", "target_contention_retry", "registers", "bad_opcode",
                        "dir_single_bit_error", "dir_double_bit_error"} ||
        (name.len() > 5 && name.substr(0, 4) == "case_");
  endfunction

  task automatic run(string name, output string reason);
    string dir;
    string path;
    reason = "";
    case (name)
      "rs_dir_i": t_rs_dir_i(reason);
      "ru_dir_i": t_ru_dir_i(reason);
      "rs_dir_s": t_rs_dir_s(reason);
      "rs_dir_s_self": t_rs_dir_s_self(reason);
      "ru_dir_s": t_ru_dir_s(reason);
      "ru_dir_s_self": t_ru_dir_s_self(reason);
      "rs_dir_e_clean": t_rs_dir_e(0, reason);
      "rs_dir_e_dirty": t_rs_dir_e(1, reason);
      "ru_dir_e_clean": t_ru_dir_e(0, reason);
      "ru_dir_e_dirty": t_ru_dir_e(1, reason);
      "read_own_e": t_read_own_e(reason);
      "multicast_inv": t_multicast(reason);
      "chain_order": t_chain_order(reason);
      "retry_grant": t_retry_grant(reason);
      "credit_zero_snp": t_credit_zero(0, reason);
      "credit_zero_rsp": t_credit_zero(1, reason);
      "credit_zero_dat": t_credit_zero(2, reason);
      "wrong_slice": t_wrong_slice(reason);
      "random_small", "random_bp", "random_init", "random_atomic", "random_io", "random_all":
      t_random(reason);
      "random_upgrade", "random_victim", "random_caching": begin
        t_random(reason);
        u_races.random_summary(name);
      end
      "reset_mid": t_reset_mid(reason);
      "first_cycle": t_first_cycle(reason);
      "axi_read_error": t_axi_read_error(reason);
      "target_ar_latency": t_target_ar_latency(reason);
      "target_fwd_latency": t_target_fwd_latency(reason);
      "target_dat_busy": t_target_dat_busy(reason);
      "target_contention": t_target_contention(0, reason);
      "target_contention_retry": t_target_contention(1, reason);
      "registers": t_registers(reason);
      "bad_opcode": t_bad_opcode(reason);
      "dir_single_bit_error": t_dir_error(0, reason);
      "dir_double_bit_error": t_dir_error(1, reason);
      default: begin
        if (!$value$plusargs("cases_dir=%s", dir)) dir = "dv/tests/cases";
        path = {dir, "/", name.substr(5, name.len() - 1)};
        // MD plays its own version of a case where there is one
        if (tb_variant_md != 0) begin
          int fd;
          fd = $fopen({path, "_md.txt"}, "r");
          if (fd != 0) begin
            $fclose(fd);
            path = {path, "_md"};
          end
        end
        u_cases.run_case({path, ".txt"}, reason);
      end
    endcase
  endtask

  // Dispatch
  `WF_TB_DISPATCH(owns(tb_test_name))

endmodule
