// Data buffer testbench against a reference of bytes, poison bits and bytes with bad parity
module tb_wf_data_buf;
  import wf_pkg::*;

  localparam int unsigned TIMEOUT = 400000;

  logic clk;
  logic rst_n;
  int unsigned cyc;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cyc <= cyc + 1;

  // Device under test
  logic       alloc_valid;
  trk_id_t    alloc_id;
  logic       inject;
  logic       mem_wr_valid;
  buf_wr_t    mem_wr;
  logic       mem_wr_ready;
  logic       ing_wr_valid;
  buf_wr_t    ing_wr;
  logic       ing_wr_ready;
  logic [3:0] ing_bank_free;
  logic       egr_rd_valid;
  buf_rd_t    egr_rd;
  logic       egr_rd_ready;
  buf_rdata_t egr_rdata;
  logic       mem_rd_valid;
  buf_rd_t    mem_rd;
  logic       mem_rd_ready;
  buf_rdata_t mem_rdata;
  err_evt_t   ras_err;
  err_evt_t   mem_ras_err;

  wf_data_buf u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .trk_buf_alloc_valid(alloc_valid),
      .trk_buf_alloc_id   (alloc_id),
      .regs_buf_inject    (inject),
      .mem_buf_wr_valid   (mem_wr_valid),
      .mem_buf_wr         (mem_wr),
      .buf_mem_wr_ready   (mem_wr_ready),
      .ing_buf_wr_valid   (ing_wr_valid),
      .ing_buf_wr         (ing_wr),
      .buf_ing_wr_ready   (ing_wr_ready),
      .buf_ing_bank_free  (ing_bank_free),
      .egr_buf_rd_valid   (egr_rd_valid),
      .egr_buf_rd         (egr_rd),
      .buf_egr_rd_ready   (egr_rd_ready),
      .buf_egr_rdata      (egr_rdata),
      .mem_buf_rd_valid   (mem_rd_valid),
      .mem_buf_rd         (mem_rd),
      .buf_mem_rd_ready   (mem_rd_ready),
      .buf_mem_rdata      (mem_rdata),
      .buf_ras_err        (ras_err),
      .buf_mem_ras_err    (mem_ras_err)
  );

  // Results
  int passed;
  int failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL @%0d: %s", cyc, what);
    end
  endfunction

  // Reference, written from the poison and injection rules of the interface
  beat_data_t ref_data         [TRK_ENTRIES][BEATS];
  bit         ref_poison       [TRK_ENTRIES][BEATS];
  beat_be_t   ref_bad          [TRK_ENTRIES][BEATS];
  bit         ref_armed;
  int         exp_err_events;
  int         seen_err_events;
  int         injections_taken;

  // Reads in flight, checked at the edge after they fire
  typedef struct {
    bit         valid;
    buf_rd_t    rd;
    beat_data_t data;
    bit         poison;
  } pending_t;

  pending_t pend           [2];
  bit       pend_bad       [2];
  bit       err_due        [2];
  buf_rd_t  err_due_rd     [2];
  int       same_cycle_bad;

  // Last cycle's R write, which is written into its bank this cycle
  bit       staged;
  buf_rd_t  staged_rd;
  int       stage_hits;
  int       shared_beats;

  function automatic void ref_reset();
    foreach (ref_data[s, b]) begin
      ref_data[s][b]   = '0;
      ref_poison[s][b] = 0;
      ref_bad[s][b]    = '0;
    end
    ref_armed = 0;
    staged = 0;
    pend[0].valid = 0;
    pend[1].valid = 0;
    err_due = '{0, 0};
  endfunction

  function automatic void ref_write(buf_wr_t wr, bit take_injection);
    for (int i = 0; i < BE_W; i++) begin
      if (wr.be[i]) begin
        ref_data[wr.slot][wr.beat][8*i+:8] = wr.data[8*i+:8];
        ref_bad[wr.slot][wr.beat][i] = take_injection;
      end
    end
    if (wr.poison && wr.be != '0) ref_poison[wr.slot][wr.beat] = 1;
    if (!wr.poison && wr.be == '1) ref_poison[wr.slot][wr.beat] = 0;
  endfunction

  // Every edge: check last cycle's reads, then apply this cycle's transfers in the order the
  // rules give (reads see the old contents, allocation clears before writes apply)
  always @(posedge clk) begin
    bit mem_wr_fire;
    bit ing_wr_fire;
    bit egr_rd_fire;
    bit mem_rd_fire;
    bit take_ing;
    bit take_mem;
    if (!rst_n) begin
      ref_reset();
    end else begin
      // error events of the reads checked last edge, one source per read port
      for (int p = 0; p < 2; p++) begin
        err_evt_t ev;
        ev = (p == 0) ? ras_err : mem_ras_err;
        if (ev.hit != '0) begin
          seen_err_events++;
          check(ev.hit == (NUM_ERR_CLS'(1) << ERR_BUF_PAR), "only parity errors are logged");
          check(err_due[p], $sformatf(
                "%s parity error logged without a bad read", (p == 0) ? "egress" : "memory"));
          if (err_due[p]) begin
            check(
                ev.line_addr == line_addr_t'({err_due_rd[p].slot, err_due_rd[p].beat}) &&
                      ev.agent == HOME_ID,
                $sformatf(
                "%s parity log names %h, expected slot %0d beat %0d",
                (p == 0) ? "egress" : "memory",
                ev.line_addr,
                err_due_rd[p].slot,
                err_due_rd[p].beat
                ));
          end
        end else begin
          check(!err_due[p], $sformatf("bad %s read not logged", (p == 0) ? "egress" : "memory"));
        end
        err_due[p] = 0;
      end
      for (int p = 1; p >= 0; p--) begin
        if (pend[p].valid) begin
          buf_rdata_t got;
          got = (p == 0) ? egr_rdata : mem_rdata;
          check(got.data == pend[p].data, $sformatf(
                "%s read slot %0d beat %0d data",
                (p == 0) ? "egress" : "memory",
                pend[p].rd.slot,
                pend[p].rd.beat
                ));
          check(got.poison == pend[p].poison, $sformatf(
                "%s read slot %0d beat %0d poison %b, expected %b",
                (p == 0) ? "egress" : "memory",
                pend[p].rd.slot,
                pend[p].rd.beat,
                got.poison,
                pend[p].poison
                ));
        end
      end
      for (int p = 0; p < 2; p++) begin
        if (pend[p].valid && pend_bad[p]) begin
          err_due[p]    = 1;
          err_due_rd[p] = pend[p].rd;
          exp_err_events++;
        end
      end
      if (pend[0].valid && pend_bad[0] && pend[1].valid && pend_bad[1]) same_cycle_bad++;

      mem_wr_fire   = mem_wr_valid && mem_wr_ready;
      ing_wr_fire   = ing_wr_valid && ing_wr_ready;
      egr_rd_fire   = egr_rd_valid && egr_rd_ready;
      mem_rd_fire   = mem_rd_valid && mem_rd_ready;

      // Write priority: R always, into the stage, and inbound DAT in any bank the stage leaves
      if (u_dut.init_done_q) begin
        logic [3:0] free_exp;
        free_exp = '1;
        if (staged) free_exp[{staged_rd.beat, staged_rd.slot[0]}] = 1'b0;
        check(ing_bank_free == free_exp, $sformatf("free banks %b, expected %b", ing_bank_free, free_exp));
        check(!mem_wr_valid || mem_wr_ready, "R write refused");
        check(!ing_wr_valid || (ing_wr_ready == free_exp[{ing_wr.beat, ing_wr.slot[0]}]),
              "inbound DAT write not taken by its free bank");
      end

      // A read of the staged beat is refused, and a read alone in its bank is taken
      if (u_dut.init_done_q) begin
        bit egr_hit;
        bit mem_hit;
        egr_hit = staged && (egr_rd == staged_rd);
        mem_hit = staged && (mem_rd == staged_rd);
        if (egr_rd_valid && egr_hit) stage_hits++;
        if (mem_rd_valid && mem_hit) stage_hits++;
        check(!(egr_rd_valid && egr_hit && egr_rd_ready), "egress read of the staged beat taken");
        check(!(mem_rd_valid && mem_hit && mem_rd_ready), "memory read of the staged beat taken");
        if (egr_rd_valid && !egr_hit &&
            !(mem_rd_valid && !mem_hit && mem_rd.beat == egr_rd.beat &&
              mem_rd.slot[0] == egr_rd.slot[0])) begin
          check(egr_rd_ready, "egress read refused alone in its bank");
        end
        if (mem_rd_valid && !mem_hit &&
            !(egr_rd_valid && !egr_hit && mem_rd.beat == egr_rd.beat &&
              mem_rd.slot[0] == egr_rd.slot[0])) begin
          check(mem_rd_ready, "memory read refused alone in its bank");
        end
      end
      staged = mem_wr_fire;
      staged_rd.slot = mem_wr.slot;
      staged_rd.beat = mem_wr.beat;

      pend[0].valid = egr_rd_fire;
      pend[1].valid = mem_rd_fire;
      if (egr_rd_fire) begin
        pend[0].rd     = egr_rd;
        pend[0].data   = ref_data[egr_rd.slot][egr_rd.beat];
        pend_bad[0]    = ref_bad[egr_rd.slot][egr_rd.beat] != '0;
        pend[0].poison = ref_poison[egr_rd.slot][egr_rd.beat] || pend_bad[0];
      end
      if (mem_rd_fire) begin
        pend[1].rd     = mem_rd;
        pend[1].data   = ref_data[mem_rd.slot][mem_rd.beat];
        pend_bad[1]    = ref_bad[mem_rd.slot][mem_rd.beat] != '0;
        pend[1].poison = ref_poison[mem_rd.slot][mem_rd.beat] || pend_bad[1];
      end

      if (alloc_valid) begin
        ref_poison[alloc_id][0] = 0;
        ref_poison[alloc_id][1] = 0;
      end
      // Writes apply in acceptance order, and inbound DAT after R in the same cycle, as when it
      // waited for R's bank
      take_ing = ref_armed && ing_wr_fire && ing_wr.be != '0;
      take_mem = ref_armed && mem_wr_fire && mem_wr.be != '0 && !take_ing;
      if (mem_wr_fire) ref_write(mem_wr, take_mem);
      if (ing_wr_fire) ref_write(ing_wr, take_ing);
      if (mem_wr_fire && ing_wr_fire && mem_wr.slot == ing_wr.slot && mem_wr.beat == ing_wr.beat) begin
        shared_beats++;
      end
      if (take_ing || take_mem) injections_taken++;
      if (inject) ref_armed = 1;
      else if (take_ing || take_mem) ref_armed = 0;
    end
  end

  // Stimulus, driven on the falling edge
  task automatic idle_inputs();
    alloc_valid  = 1'b0;
    inject       = 1'b0;
    mem_wr_valid = 1'b0;
    ing_wr_valid = 1'b0;
    egr_rd_valid = 1'b0;
    mem_rd_valid = 1'b0;
  endtask

  function automatic buf_wr_t mk_wr(trk_id_t slot, logic beat, beat_be_t be, logic poison);
    buf_wr_t wr;
    wr.slot   = slot;
    wr.beat   = beat;
    wr.be     = be;
    wr.poison = poison;
    for (int i = 0; i < DATA_W / 32; i++) wr.data[32*i+:32] = $urandom;
    return wr;
  endfunction

  // One transfer alone, held until taken
  task automatic write_ing(buf_wr_t wr);
    @(negedge clk);
    idle_inputs();
    ing_wr_valid = 1'b1;
    ing_wr = wr;
    @(posedge clk);
    while (!ing_wr_ready) @(posedge clk);
    @(negedge clk);
    ing_wr_valid = 1'b0;
  endtask

  task automatic write_mem(buf_wr_t wr);
    @(negedge clk);
    idle_inputs();
    mem_wr_valid = 1'b1;
    mem_wr = wr;
    @(posedge clk);
    while (!mem_wr_ready) @(posedge clk);
    @(negedge clk);
    mem_wr_valid = 1'b0;
  endtask

  task automatic read_egr(trk_id_t slot, logic beat, output buf_rdata_t data);
    @(negedge clk);
    idle_inputs();
    egr_rd_valid = 1'b1;
    egr_rd.slot  = slot;
    egr_rd.beat  = beat;
    @(posedge clk);
    while (!egr_rd_ready) @(posedge clk);
    @(negedge clk);
    egr_rd_valid = 1'b0;
    data = egr_rdata;
  endtask

  task automatic allocate(trk_id_t slot);
    @(negedge clk);
    idle_inputs();
    alloc_valid = 1'b1;
    alloc_id = slot;
    @(negedge clk);
    alloc_valid = 1'b0;
  endtask

  task automatic pulse_inject();
    @(negedge clk);
    idle_inputs();
    inject = 1'b1;
    @(negedge clk);
    inject = 1'b0;
  endtask

  task automatic do_reset();
    @(negedge clk);
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (!u_dut.init_done_q) @(negedge clk);
    repeat (2) @(negedge clk);
  endtask

  // Directed cases, each with the value the rules give
  task automatic test_directed();
    buf_rdata_t got;
    int events;

    // A slot left poisoned by its last user is clean for the next one
    write_ing(mk_wr(7'd20, 1'b0, '1, 1'b1));
    read_egr(7'd20, 1'b0, got);
    check(got.poison, "poisoned full write reads poisoned");
    allocate(7'd20);
    write_ing(mk_wr(7'd20, 1'b0, 32'h0000_00F0, 1'b0));
    read_egr(7'd20, 1'b0, got);
    check(!got.poison, "partial write after allocation is clean");
    read_egr(7'd20, 1'b1, got);
    check(!got.poison, "other beat clean after allocation");

    // Partial writes over poisoned data stay poisoned, a clean full write clears
    write_mem(mk_wr(7'd33, 1'b1, '1, 1'b1));
    write_ing(mk_wr(7'd33, 1'b1, 32'h0F0F_0000, 1'b0));
    read_egr(7'd33, 1'b1, got);
    check(got.poison, "clean partial write over poisoned data stays poisoned");
    write_ing(mk_wr(7'd33, 1'b1, 32'h0, 1'b0));
    read_egr(7'd33, 1'b1, got);
    check(got.poison, "a write without bytes changes nothing");
    write_ing(mk_wr(7'd33, 1'b1, '1, 1'b0));
    read_egr(7'd33, 1'b1, got);
    check(!got.poison, "clean full write clears");
    write_ing(mk_wr(7'd33, 1'b1, 32'h0000_0001, 1'b1));
    read_egr(7'd33, 1'b1, got);
    check(got.poison, "poisoned partial write sets");

    // Injection waits for a write with bytes, then poisons reads of that beat until rewritten
    events = seen_err_events;
    pulse_inject();
    write_mem(mk_wr(7'd40, 1'b0, 32'h0, 1'b0));
    read_egr(7'd40, 1'b0, got);
    check(!got.poison, "a write without bytes does not take the injection");
    write_mem(mk_wr(7'd41, 1'b1, 32'h0000_FF00, 1'b0));
    read_egr(7'd41, 1'b1, got);
    check(got.poison, "injected write reads poisoned");
    repeat (3) @(negedge clk);
    check(seen_err_events == events + 1, "one parity log for the bad read");
    write_mem(mk_wr(7'd42, 1'b1, '1, 1'b0));
    read_egr(7'd42, 1'b1, got);
    check(!got.poison, "injection is taken once");
    allocate(7'd41);
    read_egr(7'd41, 1'b1, got);
    check(got.poison, "allocation does not repair parity");
    write_ing(mk_wr(7'd41, 1'b1, 32'h0000_FF00, 1'b0));
    read_egr(7'd41, 1'b1, got);
    check(!got.poison, "rewriting the bad bytes repairs them");
    check(injections_taken == 1, "one injection taken");
  endtask

  // Random traffic on all ports against the reference
  task automatic test_random(int cycles);
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      alloc_valid = ($urandom_range(7) == 0);
      alloc_id = trk_id_t'($urandom_range(0, 15));
      inject = ($urandom_range(40) == 0);
      // Slots 0 to 15 only, so that writes, reads and allocations meet often. Nothing is held
      // when refused, because the buffer does not ask its clients to.
      mem_wr_valid = 1'($urandom_range(1));
      mem_wr = mk_wr(trk_id_t'($urandom_range(0, 15)), 1'($urandom), random_be(),
                     $urandom_range(5) == 0);
      ing_wr_valid = 1'($urandom_range(1));
      ing_wr = mk_wr(trk_id_t'($urandom_range(0, 15)), 1'($urandom), random_be(),
                     $urandom_range(5) == 0);
      egr_rd_valid = 1'($urandom_range(1));
      egr_rd.slot = trk_id_t'($urandom_range(0, 15));
      egr_rd.beat = 1'($urandom);
      mem_rd_valid = 1'($urandom_range(1));
      mem_rd.slot = trk_id_t'($urandom_range(0, 15));
      mem_rd.beat = 1'($urandom);

      // a row is never read in the cycle it is written, as the clients guarantee
      if (same_beat(egr_rd, mem_wr_valid, mem_wr) || same_beat(egr_rd, ing_wr_valid, ing_wr)) begin
        egr_rd_valid = 1'b0;
      end
      if (same_beat(mem_rd, mem_wr_valid, mem_wr) || same_beat(mem_rd, ing_wr_valid, ing_wr)) begin
        mem_rd_valid = 1'b0;
      end
    end
    @(negedge clk);
    idle_inputs();
    repeat (4) @(negedge clk);
  endtask

  function automatic bit same_beat(buf_rd_t rd, logic wr_valid, buf_wr_t wr);
    return wr_valid && (rd.slot == wr.slot) && (rd.beat == wr.beat);
  endfunction

  function automatic beat_be_t random_be();
    case ($urandom_range(
        3
    ))
      0: return '1;
      1: return '0;
      default: return {$urandom};
    endcase
  endfunction

  initial begin
    passed = 0;
    failed = 0;
    cyc = 0;
    rst_n = 1'b0;
    exp_err_events = 0;
    seen_err_events = 0;
    same_cycle_bad = 0;
    stage_hits = 0;
    shared_beats = 0;
    injections_taken = 0;
    idle_inputs();
    alloc_id = '0;
    mem_wr   = '0;
    ing_wr   = '0;
    egr_rd   = '0;
    mem_rd   = '0;
    do_reset();
    test_directed();
    test_random(20000);
    check(injections_taken > 50, $sformatf("%0d injections taken", injections_taken));
    check(seen_err_events == exp_err_events && exp_err_events > 50, $sformatf(
          "%0d parity logs, %0d bad reads", seen_err_events, exp_err_events));
    check(same_cycle_bad > 0, "no cycle with two bad reads");
    check(stage_hits > 50, $sformatf("%0d reads of the staged beat", stage_hits));
    check(shared_beats > 50, $sformatf("%0d cycles of R and DAT writes of one beat", shared_beats));
    $display("data_buf: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "data buffer tests failed");
    $finish;
  end

  initial begin
    #(2 * TIMEOUT);
    $display("data_buf: %0d passed, %0d failed (timeout)", passed, failed + 1);
    $fatal(1, "data buffer tests timed out");
  end

endmodule
