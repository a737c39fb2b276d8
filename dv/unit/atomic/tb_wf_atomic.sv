// Atomics unit testbench with the real data buffer. The testbench plays the tracker, the
// ingress, the memory interface and the egress. Expected words come from ref_atomic, written
// from the operation table of the interface specification, and expected slot contents from a
// shadow copy of every slot the testbench has written.
module tb_wf_atomic;
  import wf_pkg::*;

  localparam int unsigned SLOTS = TRK_ENTRIES;
  localparam int unsigned HANG_CYCLES = 200000;

  typedef struct {
    trk_id_t slot;
    logic [ATM_OP_W-1:0] op;
    logic [LINE_OFS_W-1:0] offset;
    line_addr_t line;
    agent_id_t agent;
    atm_word_t operand;
    atm_word_t compare;
    logic operand_poison;
    bit bad;
    atm_word_t old;
    logic old_poison;
    bit done;
    bit err;
  } atomic_t;

  logic clk;
  logic rst_n;
  int unsigned passed = 0;
  int unsigned failed = 0;
  longint cycle = 0;

  // Tracker side
  logic trk_atm_alloc_valid;
  atm_alloc_t trk_atm_alloc;
  logic atm_trk_room;
  logic trk_atm_start_valid;
  trk_id_t trk_atm_start_id;
  logic atm_trk_start_ready;
  logic atm_trk_done_valid;
  atm_done_t atm_trk_done;
  logic trk_atm_cmpl_valid;
  trk_id_t trk_atm_cmpl_id;

  // Buffer clients
  logic ing_buf_wr_valid;
  buf_wr_t ing_buf_wr;
  dat_opcode_e ing_buf_wr_opcode;
  logic buf_ing_wr_ready;
  buf_wr_t atm_buf_ing_wr;
  logic mem_buf_rd_valid;
  buf_rd_t mem_buf_rd;
  logic buf_mem_rd_ready;
  logic mem_buf_wr_valid;
  buf_wr_t mem_buf_wr;
  logic buf_mem_wr_ready;
  logic atm_buf_rd_valid;
  buf_rd_t atm_buf_rd;
  logic buf_atm_rd_ready;
  buf_rdata_t buf_atm_rdata;
  logic atm_buf_wr_valid;
  buf_wr_t atm_buf_wr;
  logic buf_atm_wr_ready;
  logic egr_buf_rd_valid;
  buf_rd_t egr_buf_rd;
  logic buf_egr_rd_ready;
  buf_rdata_t buf_egr_rdata;
  buf_rdata_t atm_egr_rdata;
  err_evt_t atm_ras_err;
  err_evt_t buf_ras_err;

  wf_atomic u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .trk_atm_alloc_valid(trk_atm_alloc_valid),
      .trk_atm_alloc      (trk_atm_alloc),
      .atm_trk_room       (atm_trk_room),
      .trk_atm_start_valid(trk_atm_start_valid),
      .trk_atm_start_id   (trk_atm_start_id),
      .atm_trk_start_ready(atm_trk_start_ready),
      .atm_trk_done_valid (atm_trk_done_valid),
      .atm_trk_done       (atm_trk_done),
      .trk_atm_cmpl_valid (trk_atm_cmpl_valid),
      .trk_atm_cmpl_id    (trk_atm_cmpl_id),
      .ing_buf_wr_valid   (ing_buf_wr_valid),
      .ing_buf_wr         (ing_buf_wr),
      .ing_buf_wr_opcode  (ing_buf_wr_opcode),
      .buf_ing_wr_ready   (buf_ing_wr_ready),
      .atm_buf_ing_wr     (atm_buf_ing_wr),
      .mem_buf_rd_valid   (mem_buf_rd_valid),
      .mem_buf_rd         (mem_buf_rd),
      .buf_mem_rd_ready   (buf_mem_rd_ready),
      .mem_buf_wr_valid   (mem_buf_wr_valid),
      .mem_buf_wr         (mem_buf_wr),
      .buf_mem_wr_ready   (buf_mem_wr_ready),
      .atm_buf_rd_valid   (atm_buf_rd_valid),
      .atm_buf_rd         (atm_buf_rd),
      .buf_atm_rd_ready   (buf_atm_rd_ready),
      .buf_atm_rdata      (buf_atm_rdata),
      .atm_buf_wr_valid   (atm_buf_wr_valid),
      .atm_buf_wr         (atm_buf_wr),
      .buf_atm_wr_ready   (buf_atm_wr_ready),
      .egr_buf_rd_valid   (egr_buf_rd_valid),
      .egr_buf_rd         (egr_buf_rd),
      .buf_egr_rd_ready   (buf_egr_rd_ready),
      .buf_egr_rdata      (buf_egr_rdata),
      .atm_egr_rdata      (atm_egr_rdata),
      .atm_ras_err        (atm_ras_err)
  );

  wf_data_buf u_buf (
      .clk             (clk),
      .rst_n           (rst_n),
      .mem_buf_wr_valid(atm_buf_wr_valid),
      .mem_buf_wr      (atm_buf_wr),
      .buf_mem_wr_ready(buf_atm_wr_ready),
      .ing_buf_wr_valid(ing_buf_wr_valid),
      .ing_buf_wr      (atm_buf_ing_wr),
      .buf_ing_wr_ready(buf_ing_wr_ready),
      .egr_buf_rd_valid(egr_buf_rd_valid),
      .egr_buf_rd      (egr_buf_rd),
      .buf_egr_rd_ready(buf_egr_rd_ready),
      .buf_egr_rdata   (buf_egr_rdata),
      .mem_buf_rd_valid(atm_buf_rd_valid),
      .mem_buf_rd      (atm_buf_rd),
      .buf_mem_rd_ready(buf_atm_rd_ready),
      .buf_mem_rdata   (buf_atm_rdata),
      .buf_ras_err     (buf_ras_err)
  );

  // Reference operation, from the operation table
  function automatic atm_word_t ref_atomic(logic [ATM_OP_W-1:0] op, atm_word_t old,
                                           atm_word_t x, atm_word_t c);
    case (op)
      ATM_ADD:  return old + x;
      ATM_SWAP: return x;
      ATM_CAS:  return (old == c) ? x : old;
      ATM_SMIN: return ($signed(old) <= $signed(x)) ? old : x;
      ATM_SMAX: return ($signed(old) >= $signed(x)) ? old : x;
      ATM_UMIN: return (old <= x) ? old : x;
      ATM_UMAX: return (old >= x) ? old : x;
      default:  return old;
    endcase
  endfunction

  // Shadow of the slots and the buffer's poison rule
  beat_data_t shadow_data[SLOTS][BEATS];
  logic shadow_poison[SLOTS][BEATS];

  function automatic void shadow_write(trk_id_t slot, logic beat, beat_data_t data, beat_be_t be,
                                       logic poison);
    for (int b = 0; b < BE_W; b++) begin
      if (be[b]) begin
        shadow_data[slot][beat][8*b+:8] = data[8*b+:8];
      end
    end
    if (poison && (be != '0)) begin
      shadow_poison[slot][beat] = 1'b1;
    end else if (!poison && (be == '1)) begin
      shadow_poison[slot][beat] = 1'b0;
    end
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // Clock, cycle count, watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > HANG_CYCLES) begin
      $display("atomic: %0d passed, %0d failed (timeout)", passed, failed + 1);
      $fatal(1, "atomic testbench hung");
    end
  end

  // Drivers act on the falling edge and look at ready just before the rising edge
  task automatic before_edge();
    #4;
  endtask

  task automatic mem_write(input trk_id_t slot, input logic beat, input beat_data_t data,
                           input beat_be_t be, input logic poison);
    bit accepted;
    @(negedge clk);
    mem_buf_wr_valid = 1'b1;
    mem_buf_wr = '{slot: slot, beat: beat, be: be, poison: poison, data: data};
    do begin
      before_edge();
      accepted = buf_mem_wr_ready;
      @(negedge clk);
    end while (!accepted);
    mem_buf_wr_valid = 1'b0;
    shadow_write(slot, beat, data, be, poison);
  endtask

  task automatic ing_write(input trk_id_t slot, input logic beat, input dat_opcode_e opcode,
                           input beat_data_t data, input beat_be_t be, input logic poison,
                           input bit masked);
    bit accepted;
    @(negedge clk);
    ing_buf_wr_valid = 1'b1;
    ing_buf_wr = '{slot: slot, beat: beat, be: be, poison: poison, data: data};
    ing_buf_wr_opcode = opcode;
    do begin
      before_edge();
      accepted = buf_ing_wr_ready;
      @(negedge clk);
    end while (!accepted);
    ing_buf_wr_valid = 1'b0;
    if (!masked) begin
      shadow_write(slot, beat, data, be, poison);
    end
  endtask

  task automatic mem_read(input trk_id_t slot, input logic beat, output buf_rdata_t rdata);
    bit accepted;
    @(negedge clk);
    mem_buf_rd_valid = 1'b1;
    mem_buf_rd = '{slot: slot, beat: beat};
    do begin
      before_edge();
      accepted = buf_mem_rd_ready;
      @(negedge clk);
    end while (!accepted);
    mem_buf_rd_valid = 1'b0;
    rdata = buf_atm_rdata;
  endtask

  task automatic egr_read(input trk_id_t slot, input logic beat, output buf_rdata_t rdata);
    bit accepted;
    @(negedge clk);
    egr_buf_rd_valid = 1'b1;
    egr_buf_rd = '{slot: slot, beat: beat};
    do begin
      before_edge();
      accepted = buf_egr_rd_ready;
      @(negedge clk);
    end while (!accepted);
    egr_buf_rd_valid = 1'b0;
    rdata = atm_egr_rdata;
  endtask

  // Word values at the sign and carry edges
  atm_word_t edges[$] = '{
      64'h0,
      64'h1,
      64'hFFFF_FFFF_FFFF_FFFF,
      64'h7FFF_FFFF_FFFF_FFFF,
      64'h8000_0000_0000_0000,
      64'h0000_0000_FFFF_FFFF,
      64'h0000_0001_0000_0000,
      64'hFFFF_FFFF_0000_0000,
      64'h0000_0000_8000_0000,
      64'h0000_0000_7FFF_FFFF,
      64'h8000_0000_0000_0001,
      64'hFFFF_FFFE_FFFF_FFFF
  };

  function automatic atm_word_t pick_word();
    if ($urandom_range(2) == 0) begin
      return {$urandom, $urandom};
    end
    return edges[$urandom_range(edges.size() - 1)];
  endfunction

  // Monitors: done events and error logs
  atomic_t batch[$];
  int done_seen = 0;
  int err_logs = 0;
  line_addr_t err_line_q[$];
  agent_id_t err_agent_q[$];

  always @(posedge clk) begin
    if (rst_n && atm_trk_done_valid) begin
      int found;
      found = -1;
      foreach (batch[i]) begin
        if ((batch[i].slot == atm_trk_done.trk_id) && !batch[i].done) begin
          found = i;
        end
      end
      check(found >= 0, $sformatf("done for slot %0d expected once", atm_trk_done.trk_id));
      if (found >= 0) begin
        batch[found].done = 1'b1;
        batch[found].err = atm_trk_done.err;
      end
      done_seen++;
    end
    if (rst_n && atm_ras_err.hit[ERR_PROTO]) begin
      err_logs++;
      err_line_q.push_back(atm_ras_err.line_addr);
      err_agent_q.push_back(atm_ras_err.agent);
    end
    check(atm_ras_err.hit == '0 || atm_ras_err.hit == (NUM_ERR_CLS'(1) << ERR_PROTO),
          "the atomics unit logs protocol errors only");
  end

  // Noise on the other clients while atomics run: memory-interface writes and egress reads of
  // slots outside the batch, and snoop data into them
  bit noise_on = 0;
  trk_id_t noise_wr_slots[$];
  trk_id_t noise_rd_slots[$];

  task automatic noise_mem_writes();
    while (noise_on) begin
      trk_id_t slot;
      slot = noise_wr_slots[$urandom_range(noise_wr_slots.size() - 1)];
      mem_write(slot, 1'($urandom), {8{$urandom}}, beat_be_t'({$urandom}), 1'b0);
    end
  endtask

  task automatic noise_ing_writes();
    while (noise_on) begin
      trk_id_t slot;
      slot = noise_wr_slots[$urandom_range(noise_wr_slots.size() - 1)];
      ing_write(slot, 1'($urandom), DAT_SNP_RESP_DATA, {8{$urandom}}, '1, 1'($urandom_range(3) == 0),
                0);
    end
  endtask

  task automatic noise_egr_reads();
    while (noise_on) begin
      trk_id_t slot;
      logic beat;
      buf_rdata_t rdata;
      slot = noise_rd_slots[$urandom_range(noise_rd_slots.size() - 1)];
      beat = 1'($urandom);
      egr_read(slot, beat, rdata);
      check(rdata.data == shadow_data[slot][beat] && rdata.poison == shadow_poison[slot][beat],
            $sformatf("egress read of slot %0d beat %0d beside the atomics", slot, beat));
    end
  endtask

  // One batch: allocate, fill the slots, pull the operands, start back to back, check, free
  // In edge mode atomic k of the run takes operation k mod 7 and an old word and operand from
  // the edge list, so 63 batches cover every operation on every pair.
  task automatic run_batch(input int count, input bit with_noise, input int bad_percent,
                           input int poison_percent, input int edge_base, input string name);
    trk_id_t slots[$];
    int first_start;
    int last_start;
    int logs_before;

    batch.delete();
    done_seen = 0;
    logs_before = err_logs;
    err_line_q.delete();
    err_agent_q.delete();

    // Distinct slots, the rest for noise
    for (int s = 0; s < SLOTS; s++) begin
      slots.push_back(trk_id_t'(s));
    end
    slots.shuffle();
    noise_wr_slots.delete();
    noise_rd_slots.delete();
    for (int s = count; s < SLOTS; s++) begin
      if (s % 2 == 0) begin
        noise_wr_slots.push_back(slots[s]);
      end else begin
        noise_rd_slots.push_back(slots[s]);
      end
    end

    for (int i = 0; i < count; i++) begin
      atomic_t a;
      a.slot = slots[i];
      a.op = (edge_base >= 0) ? ATM_OP_W'((edge_base + i) % 7) : ATM_OP_W'($urandom_range(ATM_UMAX));
      a.offset = {3'($urandom), 3'b000};
      a.line = {$urandom, 10'($urandom)};
      a.agent = agent_id_t'($urandom_range(NUM_CACHE_AGENTS - 1));
      a.operand = pick_word();
      a.compare = pick_word();
      a.operand_poison = ($urandom_range(99) < poison_percent);
      a.bad = 0;
      if ($urandom_range(99) < bad_percent) begin
        a.bad = 1;
        if ($urandom_range(1) == 0) begin
          a.op = 3'd7;
        end else begin
          a.offset[2:0] = 3'($urandom_range(1, 7));
        end
      end
      a.done = 0;
      a.err = 0;
      batch.push_back(a);
    end

    // Allocation, one per cycle while there is room
    foreach (batch[i]) begin
      @(negedge clk);
      while (!atm_trk_room) begin
        @(negedge clk);
      end
      trk_atm_alloc_valid = 1'b1;
      trk_atm_alloc = '{
          trk_id: batch[i].slot,
          op: batch[i].op,
          offset: batch[i].offset,
          line_addr: batch[i].line,
          agent: batch[i].agent
      };
    end
    @(negedge clk);
    trk_atm_alloc_valid = 1'b0;

    // Old lines from memory or snoop data, then the operands on WR_DATA in random order
    foreach (batch[i]) begin
      for (int beat = 0; beat < BEATS; beat++) begin
        beat_data_t data;
        logic poison;
        data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        if ((edge_base >= 0) && (beat == batch[i].offset[LINE_OFS_W-1])) begin
          data[64*batch[i].offset[4:3]+:64] = edges[((edge_base + i) / 7) % edges.size()];
        end else begin
          data[64*batch[i].offset[4:3]+:64] = pick_word();
        end
        poison = ($urandom_range(99) < poison_percent);
        if ($urandom_range(1) == 0) begin
          mem_write(batch[i].slot, 1'(beat), data, '1, poison);
        end else begin
          ing_write(batch[i].slot, 1'(beat), DAT_SNP_RESP_DATA, data, '1, poison, 0);
        end
      end
      batch[i].old = shadow_data[batch[i].slot][batch[i].offset[5]][64*batch[i].offset[4:3]+:64];
      batch[i].old_poison = shadow_poison[batch[i].slot][batch[i].offset[5]];
      // CAS succeeds about half the time
      if ((batch[i].op == ATM_CAS) && ($urandom_range(1) == 0)) begin
        batch[i].compare = batch[i].old;
      end
      // CAS compares that fail by one bit in either half, to use both equality stages
      if (edge_base >= 0) begin
        int k;
        k = edge_base + i;
        batch[i].operand = edges[(k / (7 * edges.size())) % edges.size()];
        if (batch[i].op == ATM_CAS) begin
          batch[i].compare = (k % 3 == 0) ? batch[i].old :
              batch[i].old ^ ((k % 3 == 1) ? 64'h1 : 64'h1_0000_0000);
        end
      end
    end

    begin
      int order[$];
      foreach (batch[i]) begin
        order.push_back(i);
        order.push_back(i + count);
      end
      order.shuffle();
      foreach (order[k]) begin
        int i;
        logic beat;
        beat_data_t data;
        i = order[k] % count;
        beat = (order[k] >= count);
        data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        if (!beat) begin
          data[127:0] = {batch[i].compare, batch[i].operand};
        end
        ing_write(batch[i].slot, beat, DAT_WR_DATA, data, '1, beat ? 1'b0 : batch[i].operand_poison,
                  1);
      end
    end

    // The slots still hold the old lines, every WR_DATA beat having been masked
    foreach (batch[i]) begin
      buf_rdata_t rdata;
      mem_read(batch[i].slot, batch[i].offset[5], rdata);
      check(rdata.data == shadow_data[batch[i].slot][batch[i].offset[5]],
            $sformatf("%s: WR_DATA left slot %0d alone", name, batch[i].slot));
    end

    // Starts back to back
    noise_on = with_noise;
    fork
      if (with_noise) noise_mem_writes();
      if (with_noise) noise_ing_writes();
      if (with_noise) noise_egr_reads();
      begin
        first_start = -1;
        foreach (batch[i]) begin
          bit accepted;
          @(negedge clk);
          trk_atm_start_valid = 1'b1;
          trk_atm_start_id = batch[i].slot;
          do begin
            before_edge();
            accepted = atm_trk_start_ready;
            if (accepted && first_start < 0) begin
              first_start = int'(cycle);
            end
            if (accepted) begin
              last_start = int'(cycle);
            end
            if (!accepted) begin
              @(negedge clk);
            end
          end while (!accepted);
        end
        @(negedge clk);
        trk_atm_start_valid = 1'b0;
        while (done_seen < count) begin
          @(negedge clk);
        end
        noise_on = 0;
      end
    join

    if (!with_noise) begin
      check(last_start - first_start == count - 1,
            $sformatf("%s: %0d starts took %0d cycles", name, count, last_start - first_start + 1));
    end

    // Results in the slot, old word toward the requester, error flags and logs
    foreach (batch[i]) begin
      atm_word_t expect_word;
      logic expect_poison;
      logic word_beat;
      buf_rdata_t rdata;
      word_beat = batch[i].offset[5];
      check(batch[i].done && (batch[i].err == batch[i].bad),
            $sformatf("%s: slot %0d done with err %0d", name, batch[i].slot, batch[i].err));
      if (!batch[i].bad) begin
        expect_word = ref_atomic(batch[i].op, batch[i].old, batch[i].operand, batch[i].compare);
        expect_poison = batch[i].old_poison || batch[i].operand_poison;
        shadow_write(batch[i].slot, word_beat, {4{expect_word}},
                     beat_be_t'(8'hFF) << (8 * batch[i].offset[4:3]), expect_poison);
      end
      for (int beat = 0; beat < BEATS; beat++) begin
        mem_read(batch[i].slot, 1'(beat), rdata);
        check(rdata.data == shadow_data[batch[i].slot][beat] &&
              rdata.poison == shadow_poison[batch[i].slot][beat],
              $sformatf("%s: op %0d slot %0d beat %0d line written back (old %h x %h c %h)",
                        name, batch[i].op, batch[i].slot, beat, batch[i].old, batch[i].operand,
                        batch[i].compare));
      end
      if (!batch[i].bad) begin
        egr_read(batch[i].slot, word_beat, rdata);
        check(rdata.data[64*batch[i].offset[4:3]+:64] == batch[i].old &&
              rdata.poison == batch[i].old_poison,
              $sformatf("%s: slot %0d COMP_DATA carries the old word", name, batch[i].slot));
      end
    end

    // One log per malformed atomic, naming its line and agent
    begin
      int bad_count;
      bad_count = 0;
      foreach (batch[i]) begin
        if (batch[i].bad) begin
          int found;
          found = 0;
          foreach (err_line_q[k]) begin
            if (err_line_q[k] == batch[i].line && err_agent_q[k] == batch[i].agent) begin
              found = 1;
            end
          end
          check(found == 1, $sformatf("%s: malformed atomic of slot %0d logged", name,
                                      batch[i].slot));
          bad_count++;
        end
      end
      check(err_logs - logs_before == bad_count,
            $sformatf("%s: %0d error logs for %0d malformed", name, err_logs - logs_before,
                      bad_count));
    end

    // Free in random order
    batch.shuffle();
    foreach (batch[i]) begin
      @(negedge clk);
      trk_atm_cmpl_valid = 1'b1;
      trk_atm_cmpl_id = batch[i].slot;
    end
    @(negedge clk);
    trk_atm_cmpl_valid = 1'b0;
    @(negedge clk);
    check(atm_trk_room, $sformatf("%s: room after every row is freed", name));
  endtask

  // Table limit: sixteen rows, no room until one frees
  task automatic room_test();
    for (int i = 0; i < ATM_ROWS; i++) begin
      @(negedge clk);
      check(atm_trk_room, $sformatf("room before allocation %0d", i));
      trk_atm_alloc_valid = 1'b1;
      trk_atm_alloc = '{
          trk_id: trk_id_t'(i * 5),
          op: ATM_ADD,
          offset: '0,
          line_addr: '0,
          agent: '0
      };
    end
    @(negedge clk);
    trk_atm_alloc_valid = 1'b0;
    check(!atm_trk_room, "no room with sixteen atomics in flight");
    repeat (3) @(negedge clk);
    check(!atm_trk_room, "still no room");
    trk_atm_cmpl_valid = 1'b1;
    trk_atm_cmpl_id = trk_id_t'(35);
    @(negedge clk);
    trk_atm_cmpl_valid = 1'b0;
    @(negedge clk);
    check(atm_trk_room, "room once one row is freed");
    for (int i = 0; i < ATM_ROWS; i++) begin
      if (i != 7) begin
        @(negedge clk);
        trk_atm_cmpl_valid = 1'b1;
        trk_atm_cmpl_id = trk_id_t'(i * 5);
      end
    end
    @(negedge clk);
    trk_atm_cmpl_valid = 1'b0;
  endtask

  initial begin
    rst_n = 1'b0;
    trk_atm_alloc_valid = 1'b0;
    trk_atm_alloc = '0;
    trk_atm_start_valid = 1'b0;
    trk_atm_start_id = '0;
    trk_atm_cmpl_valid = 1'b0;
    trk_atm_cmpl_id = '0;
    ing_buf_wr_valid = 1'b0;
    ing_buf_wr = '0;
    ing_buf_wr_opcode = DAT_WR_DATA;
    mem_buf_rd_valid = 1'b0;
    mem_buf_rd = '0;
    mem_buf_wr_valid = 1'b0;
    mem_buf_wr = '0;
    egr_buf_rd_valid = 1'b0;
    egr_buf_rd = '0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int b = 0; b < BEATS; b++) begin
        shadow_data[s][b] = '0;
        shadow_poison[s][b] = 1'b0;
      end
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (70) @(negedge clk);

    for (int round = 0; round < 63; round++) begin
      run_batch(16, 0, 0, 0, 16 * round, $sformatf("edge pairs %0d", round));
    end
    room_test();
    for (int round = 0; round < 20; round++) begin
      run_batch($urandom_range(1, 16), 1, 0, 0, -1, $sformatf("random with traffic %0d", round));
    end
    for (int round = 0; round < 6; round++) begin
      run_batch(16, 1, 0, 30, -1, $sformatf("poison %0d", round));
    end
    for (int round = 0; round < 6; round++) begin
      run_batch(16, 1, 40, 10, -1, $sformatf("malformed %0d", round));
    end

    $display("atomic: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "atomic failed");
    end
    $finish;
  end

endmodule
