// Test sequences of the memory interface testbench

localparam line_addr_t LINE_BASE = line_addr_t'(42'h01_2345_6000);

function automatic line_addr_t test_line(int n);
  return LINE_BASE + line_addr_t'(n * 37);
endfunction

function automatic line_addr_t err_line(bit write_err, int n);
  line_addr_t line;
  line = test_line(n);
  line[LINE_ADDR_W-1-:4] = write_err ? WRITE_ERR_TAG : READ_ERR_TAG;
  return line;
endfunction

// Index of an idle entry, waiting for one if needed
task automatic get_trk(output trk_id_t t);
  int pick;
  pick = free_trk();
  while (pick < 0) begin
    @(posedge clk);
    pick = free_trk();
  end
  t = trk_id_t'(pick);
endtask

// Index of an idle entry within a bound, so a design that never frees one fails the test
task automatic get_trk_bounded(output trk_id_t t, output bit ok, input string what);
  int waited;
  int pick;
  waited = 0;
  pick = free_trk();
  while (pick < 0 && waited < 5000) begin
    @(posedge clk);
    waited++;
    pick = free_trk();
  end
  ok = (pick >= 0);
  check(ok, $sformatf("%s: a tracker entry comes free", what));
  t = trk_id_t'(ok ? pick : 0);
endtask

task automatic wait_until_idle_trk(trk_id_t t, string what, int timeout = 5000);
  int waited;
  waited = 0;
  while (trk_use[t] != T_IDLE && waited < timeout) begin
    @(posedge clk);
    waited++;
  end
  check(waited < timeout, $sformatf("%s: trk %0d finishes", what, t));
endtask

task automatic wait_held(trk_id_t t, string what);
  int waited;
  waited = 0;
  while (!wr_held[t] && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  check(wr_held[t], $sformatf("%s: write of trk %0d held", what, t));
endtask

task automatic wait_aw_count(int n, string what);
  int waited;
  waited = 0;
  while (u_slave.aw_count < n && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  check(u_slave.aw_count >= n, $sformatf("%s: %0d writes on AXI", what, n));
endtask

task automatic do_reset(int cycles);
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (cycles) begin
    @(posedge clk);
    check(
        !arvalid && !awvalid && !wvalid && !rready && !bready && !mem_trk_rd_ready &&
          !mem_trk_wr_ready && !buf_ing_wr_ready && !buf_egr_rd_ready,
        "reset: no port accepts or issues");
  end
  reset_trk_model();
  clear_counts();
  slave_defaults();
  ref_data   = u_slave.mem_data;
  ref_poison = u_slave.mem_poison;
  b2_reset_ref();
  rst_n <= 1'b1;
endtask

task automatic wait_buffers_ready();
  while (!buf_ing_wr_ready || !b2_egr_rd_ready) @(posedge clk);
endtask

// A read presented in the first cycle after reset is taken once the unit runs
task automatic test_first_cycle_after_reset();
  trk_id_t t;
  longint  accept;
  do_reset(6);
  #1ns;
  t = 7'd3;
  trk_use[t] = T_READ;
  trk_line[t] = test_line(500);
  rd_dropped[t] = 0;
  rd_deferred[t] = 0;
  rd_ambiguous[t] = 0;
  rd_got_data[t] = 0;
  trk_mem_rd_valid = 1'b1;
  trk_mem_rd = '{trk_id: t, line_addr: trk_line[t], spec: 1'b1, meta_only: 1'b0};
  @(posedge clk);
  check(!mem_trk_rd_ready, "first cycle after reset: read not yet taken");
  while (!(trk_mem_rd_valid && mem_trk_rd_ready)) @(posedge clk);
  accept = cyc;
  @(posedge clk);
  check(arvalid && araddr == {trk_line[t], 6'b0},
        "first cycle after reset: ARVALID the cycle after acceptance");
  check(accept <= cyc, "first cycle after reset: read taken");
  wait_idle("first cycle after reset");
  check_counts("first cycle after reset");
endtask

// ARVALID is seen in the cycle after trk_mem_rd_valid && mem_trk_rd_ready
task automatic test_ar_timing();
  for (int n = 0; n < 8; n++) begin
    trk_id_t t;
    get_trk(t);
    issue_read(t, test_line(n));
    while (!(trk_mem_rd_valid && mem_trk_rd_ready && trk_mem_rd.trk_id == t)) @(posedge clk);
    @(posedge clk);
    check(arvalid && araddr == {test_line(n
          ), 6'b0} && arlen == 8'd1 && arsize == 3'd5 && arburst == 2'b01, $sformatf(
          "AR timing: read %0d on AR the next cycle", n));
    wait_cycles($urandom_range(3, 20));
  end
  wait_idle("AR timing");
  check_counts("AR timing");
endtask

task automatic test_read_basic();
  u_slave.interleave = 1;
  u_slave.r_gap_pct = 20;
  u_slave.ar_ready_pct = 70;
  for (int n = 0; n < 60; n++) begin
    trk_id_t t;
    get_trk(t);
    issue_read(t, test_line($urandom_range(40)));
    wait_cycles($urandom_range(0, 2));
  end
  wait_idle("basic reads");
  check_counts("basic reads");
  slave_defaults();
endtask

// 64 reads on AXI at once, the 65th waits for a slot
task automatic test_outstanding();
  trk_id_t t;
  int start;
  int ars;
  u_slave.freeze_r = 1;
  start = reads_accepted;
  ars = u_slave.ar_count;
  for (int n = 0; n < READ_SLOTS; n++) begin
    get_trk(t);
    issue_read(t, test_line(100 + n));
  end
  while (u_slave.ar_count < ars + READ_SLOTS) @(posedge clk);
  wait_cycles(5);
  check(u_slave.reads.size() == READ_SLOTS, "outstanding: 64 reads on AXI");
  check(!mem_trk_rd_ready, "outstanding: no read slot left");
  get_trk(t);
  issue_read(t, test_line(200));
  wait_cycles(30);
  check(reads_accepted - start == READ_SLOTS, "outstanding: 65th read waits");
  u_slave.freeze_r = 0;
  wait_idle("outstanding");
  check_counts("outstanding");
endtask

// 64 reads whose beats arrive back to back are written into the buffer one per cycle
task automatic test_stream();
  longint first;
  longint last;
  int writes;
  int r_taken;
  trk_id_t t;
  int ars;
  u_slave.freeze_r = 1;
  u_slave.lat_min = 1;
  u_slave.lat_max = 1;
  ars = u_slave.ar_count;
  for (int n = 0; n < READ_SLOTS; n++) begin
    get_trk(t);
    issue_read(t, test_line(300 + n));
  end
  while (u_slave.ar_count < ars + READ_SLOTS) @(posedge clk);
  wait_cycles(4);
  u_slave.freeze_r = 0;
  first = -1;
  last = -1;
  writes = 0;
  r_taken = 0;
  while (writes < 2 * READ_SLOTS && (first < 0 || cyc - first < 1000)) begin
    @(posedge clk);
    if (rvalid && rready) r_taken++;
    if (mem_buf_wr_valid && buf_mem_wr_ready) begin
      if (first < 0) first = cyc;
      last = cyc;
      writes++;
    end
  end
  check(writes == 2 * READ_SLOTS, $sformatf("stream: %0d beats written", writes));
  check(last - first + 1 == 2 * READ_SLOTS, $sformatf(
        "stream: 128 beats written in %0d cycles", last - first + 1));
  check(r_taken >= 2 * READ_SLOTS - 1, "stream: R taken every cycle");
  wait_idle("stream");
  check_counts("stream");
  slave_defaults();
endtask

// Marker in a slot, so a dropped read that writes the buffer shows
task automatic mark_slot(trk_id_t t, output beat_data_t marker[2]);
  marker[0] = rand_beat();
  marker[1] = rand_beat();
  fill_slot(t, marker[0], marker[1], 1'b0);
  while (fills_left[t] != 0) @(posedge clk);
endtask

task automatic check_slot(trk_id_t t, beat_data_t want0, beat_data_t want1, string what);
  issue_peek(t);
  while (peeks_left[t] != 0) @(posedge clk);
  check(peek_data[t][0] == want0 && peek_data[t][1] == want1, what);
endtask

task automatic test_drop_phases();
  trk_id_t t;
  trk_id_t w;
  beat_data_t marker[2];
  line_addr_t line;

  // Held behind a write, dropped before AR
  line = test_line(600);
  u_slave.freeze_aw = 1;
  get_trk(w);
  issue_write(w, line, '1, 0);
  wait_held(w, "drop before AR");
  get_trk(t);
  mark_slot(t, marker);
  issue_read(t, line);
  wait_cycles(10);
  check(count_line(u_slave.ar_lines, line) == 0, "drop before AR: read held");
  issue_drop(t);
  wait_cycles(5);
  u_slave.freeze_aw = 0;
  wait_until_idle_trk(t, "drop before AR");
  check(count_line(u_slave.ar_lines, line) == 1, "drop before AR: read still issued");
  check_slot(t, marker[0], marker[1], "drop before AR: slot untouched");

  // Waiting in the AR register
  line = test_line(601);
  u_slave.freeze_ar = 1;
  get_trk(t);
  mark_slot(t, marker);
  issue_read(t, line);
  wait_cycles(6);
  check(arvalid && araddr == {line, 6'b0}, "drop in AR: read on AR");
  issue_drop(t);
  wait_cycles(3);
  u_slave.freeze_ar = 0;
  wait_until_idle_trk(t, "drop in AR");
  check_slot(t, marker[0], marker[1], "drop in AR: slot untouched");

  // After AR, before any beat
  line = test_line(602);
  u_slave.freeze_r = 1;
  get_trk(t);
  mark_slot(t, marker);
  issue_read(t, line);
  while (count_line(u_slave.ar_lines, line) == 0) @(posedge clk);
  wait_cycles(3);
  issue_drop(t);
  wait_cycles(3);
  u_slave.freeze_r = 0;
  wait_until_idle_trk(t, "drop after AR");
  check_slot(t, marker[0], marker[1], "drop after AR: slot untouched");

  // Between the beats
  line = test_line(603);
  u_slave.hold_second_beat = 1;
  get_trk(t);
  mark_slot(t, marker);
  issue_read(t, line);
  while (!(mem_buf_wr_valid && buf_mem_wr_ready && mem_buf_wr.slot == t)) @(posedge clk);
  issue_drop(t);
  wait_cycles(4);
  u_slave.hold_second_beat = 0;
  wait_until_idle_trk(t, "drop between beats");
  check_slot(t, ref_peek_data(line, 0), marker[1], "drop between beats: only beat 0 written");

  // After the data landed
  line = test_line(604);
  get_trk(t);
  issue_read(t, line);
  while (trk_use[t] == T_READ) @(posedge clk);
  issue_drop(t);
  wait_idle("drop after data");
  check_slot(t, ref_peek_data(line, 0), ref_peek_data(line, 1), "drop after data: data kept");
  wait_idle("drop phases");
  check_counts("drop phases");
endtask

// A read waits for the B of an older write to its line
task automatic test_raw();
  trk_id_t t;
  trk_id_t w;
  line_addr_t line;

  line = test_line(700);
  u_slave.freeze_b = 1;
  get_trk(w);
  issue_write(w, line, '1, 0);
  wait_until_idle_trk(w, "RAW after AW");
  get_trk(t);
  issue_read(t, line);
  wait_cycles(40);
  check(count_line(u_slave.ar_lines, line) == 0, "RAW after AW: read waits for B");
  u_slave.freeze_b = 0;
  wait_idle("RAW after AW");

  line = test_line(701);
  u_slave.freeze_aw = 1;
  get_trk(w);
  issue_write(w, line, 64'h0000_ffff_0000_ff00, 0);
  wait_held(w, "RAW before AW");
  get_trk(t);
  issue_read(t, line);
  wait_cycles(40);
  check(count_line(u_slave.ar_lines, line) == 0, "RAW before AW: read waits");
  u_slave.freeze_aw = 0;
  wait_idle("RAW before AW");
  check_memory("RAW");
  check_counts("RAW");
endtask

// A write to a line on AXI waits for its B
task automatic test_waw();
  trk_id_t w1;
  trk_id_t w2;
  trk_id_t t;
  line_addr_t line;
  int aws;
  line = test_line(800);
  u_slave.freeze_b = 1;
  aws = u_slave.aw_count;
  get_trk(w1);
  issue_write(w1, line, '1, 0);
  wait_until_idle_trk(w1, "WAW first write");
  get_trk(w2);
  issue_write(w2, line, 64'hffff_0000_ffff_0000, 0);
  wait_held(w2, "WAW");
  get_trk(t);
  issue_read(t, line);
  wait_cycles(40);
  check(u_slave.aw_count == aws + 1, "WAW: second write waits for the first B");
  check(trk_use[w2] == T_WRITE, "WAW: second slot still owned");
  u_slave.freeze_b = 0;
  wait_idle("WAW");
  check(count_line(u_slave.aw_lines, line) == 2, "WAW: two writes on AXI");
  check_memory("WAW");
  check_counts("WAW");
endtask

// With AW stalled, a write to another line fills the AW register, so writes behind it stay
// queued and can combine
task automatic block_aw();
  trk_id_t b;
  u_slave.freeze_aw = 1;
  get_trk(b);
  issue_write(b, test_line(1500 + $urandom_range(400)), '1, 0);
  while (!(awvalid && !awready)) @(posedge clk);
endtask

// Writes to a line whose write has not reached AW are combined, newer bytes over older
task automatic test_combine();
  trk_id_t w[3];
  line_addr_t line;
  line_be_t masks[3];

  line  = test_line(900);
  masks = '{'1, 64'h0000_0000_ff00_ff0f, 64'hf000_0000_0ff0_00ff};
  block_aw();
  for (int i = 0; i < 3; i++) begin
    get_trk(w[i]);
    issue_write(w[i], line, masks[i], 0);
    wait_held(w[i], "combine");
  end
  wait_cycles(30);
  check(trk_use[w[0]] == T_WRITE && trk_use[w[1]] == T_IDLE && trk_use[w[2]] == T_IDLE,
        "combine: newer slots freed after merging, the oldest kept");
  u_slave.freeze_aw = 0;
  wait_idle("combine");
  check(count_line(u_slave.aw_lines, line) == 1, "combine: one write on AXI");
  check_memory("combine full");

  // Partial over partial: strobes are the union
  line  = test_line(901);
  masks = '{64'h0000_0000_0000_00ff, 64'h00ff_0000_0000_0f00, 64'h0};
  block_aw();
  for (int i = 0; i < 2; i++) begin
    get_trk(w[i]);
    issue_write(w[i], line, masks[i], 0);
    wait_held(w[i], "combine partial");
  end
  wait_cycles(20);
  u_slave.freeze_aw = 0;
  wait_idle("combine partial");
  check(count_line(u_slave.aw_lines, line) == 1, "combine partial: one write on AXI");
  check_memory("combine partial");

  // A poisoned partial write merged over a clean one poisons each beat it touches, since
  // poison is kept per beat
  line = test_line(902);
  block_aw();
  get_trk(w[0]);
  issue_write(w[0], line, '1, 0);
  wait_held(w[0], "combine poison");
  get_trk(w[1]);
  issue_write(w[1], line, 64'h0000_0000_0000_0f00, 1);
  wait_held(w[1], "combine poison");
  wait_cycles(20);
  u_slave.freeze_aw = 0;
  wait_idle("combine poison");
  ref_poison[{line, 1'b0}] = '1;
  check_memory("combine poison");
  check_counts("combine");
endtask

// A combine shares the buffer read port with W data, and while memory takes every beat it is
// not held until the W data of unrelated writes has all been read
task automatic test_combine_during_w_stream();
  trk_id_t first;
  trk_id_t older;
  trk_id_t newer;
  trk_id_t queued[8];
  trk_id_t t;
  line_addr_t line;
  int unread;

  // Older write queued behind one waiting for its B
  line = test_line(1200);
  u_slave.freeze_b = 1;
  get_trk(first);
  issue_write(first, line, '1, 0);
  wait_until_idle_trk(first, "combine during W");
  get_trk(older);
  issue_write(older, line, 64'h00ff_00ff_0f0f_f0f0, 0);
  wait_held(older, "combine during W");

  // Unrelated writes pile up behind a stalled AW
  block_aw();
  for (int n = 0; n < 8; n++) begin
    get_trk(queued[n]);
    issue_write(queued[n], test_line(1210 + n), '1, 0);
  end
  for (int n = 0; n < 8; n++) begin
    wait_held(queued[n], "combine during W");
  end

  // Combine once their W data streams, with more unrelated writes behind it
  u_slave.freeze_aw = 0;
  while (!mem_buf_rd_valid) @(posedge clk);
  get_trk(newer);
  issue_write(newer, line, 64'h0ff0_0000_ffff_000f, 0);
  for (int n = 0; n < 4; n++) begin
    get_trk(t);
    issue_write(t, test_line(1220 + n), '1, 0);
  end
  // The newer slot frees when its merge ends, with unrelated slots still to read
  wait_until_idle_trk(newer, "combine during W");
  unread = 0;
  for (int i = 0; i < TRK_ENTRIES; i++) begin
    if (trk_use[i] == T_WRITE && trk_id_t'(i) != older) unread++;
  end
  check(unread > 0, "combine during W: merge done while unrelated W data is still unread");

  u_slave.freeze_b = 0;
  wait_idle("combine during W");
  check(count_line(u_slave.aw_lines, line) == 2, "combine during W: two writes of the line on AXI");
  check_memory("combine during W");
  check_counts("combine during W");
endtask

// Placeholders hold reads until cancelled or until the write that replaces them has its B
task automatic test_hold();
  trk_id_t t;
  trk_id_t w;
  trk_id_t w2;
  line_addr_t line;

  line = test_line(1000);
  issue_hold(line);
  wait_cycles(2);
  get_trk(t);
  issue_read(t, line);
  wait_cycles(40);
  check(count_line(u_slave.ar_lines, line) == 0, "hold: read waits");
  issue_cancel(line);
  wait_idle("hold cancel");
  check(count_line(u_slave.ar_lines, line) == 1, "hold cancel: read issued");

  line = test_line(1001);
  issue_hold(line);
  wait_cycles(2);
  get_trk(t);
  issue_read(t, line);
  u_slave.freeze_b = 1;
  get_trk(w);
  issue_write(w, line, '1, 0);
  wait_until_idle_trk(w, "hold replaced");
  wait_cycles(40);
  check(count_line(u_slave.ar_lines, line) == 0, "hold replaced: read waits for the B");
  u_slave.freeze_b = 0;
  wait_idle("hold replaced");

  // Cancelling the placeholder leaves the older write in force
  line = test_line(1002);
  u_slave.freeze_b = 1;
  get_trk(w);
  issue_write(w, line, '1, 0);
  wait_until_idle_trk(w, "hold over write");
  issue_hold(line);
  wait_cycles(2);
  get_trk(t);
  issue_read(t, line);
  wait_cycles(5);
  issue_cancel(line);
  wait_cycles(40);
  check(count_line(u_slave.ar_lines, line) == 0, "hold over write: read waits for the B");
  u_slave.freeze_b = 0;
  wait_idle("hold over write");

  // The replacing write combines with an older queued write of the line
  line = test_line(1003);
  block_aw();
  get_trk(w);
  issue_write(w, line, 64'h0000_ffff_0000_ffff, 0);
  wait_held(w, "hold combine");
  issue_hold(line);
  wait_cycles(2);
  get_trk(t);
  issue_read(t, line);
  wait_cycles(5);
  get_trk(w2);
  issue_write(w2, line, 64'hff00_00ff_ff00_00ff, 0);
  wait_held(w2, "hold combine");
  wait_cycles(20);
  u_slave.freeze_aw = 0;
  wait_idle("hold combine");
  check(count_line(u_slave.aw_lines, line) == 1, "hold combine: one write on AXI");
  check_memory("hold");
  check_counts("hold");
endtask

// With AW held back, the write queue takes MEM_WQ_ENTRIES writes beyond the one in the AW
// register, whose beats are read into the W queue at once, then refuses until one is sent
task automatic test_write_queue_full();
  trk_id_t t;
  int held;
  int start;
  start = writes_accepted;
  u_slave.freeze_aw = 1;
  for (int n = 0; n < MEM_WQ_ENTRIES + 3; n++) begin
    get_trk(t);
    issue_write(t, test_line(1100 + n), '1, 0);
  end
  wait_cycles(60);
  held = writes_accepted - start;
  check(held == MEM_WQ_ENTRIES + 1, $sformatf("queue full: %0d writes held", held));
  check(trk_mem_wr_valid && !mem_trk_wr_ready, "queue full: next write refused");
  u_slave.freeze_aw = 0;
  wait_idle("queue full");
  check_memory("queue full");
  check_counts("queue full");
endtask

// With B held back, a write gives back its write-queue entry and slot once its W beats are
// sent, and the table takes MEM_WR_PENDING writes in all
task automatic test_write_pending_full();
  trk_id_t t;
  int held;
  int freed;
  int start;
  int start_freed;
  int start_aw;
  bit ok;
  start = writes_accepted;
  start_freed = writes_freed;
  start_aw = u_slave.aw_count;
  u_slave.freeze_b = 1;
  for (int n = 0; n < MEM_WR_PENDING + 2; n++) begin
    get_trk_bounded(t, ok, "pending full");
    if (!ok) break;
    issue_write(t, test_line(1300 + n), '1, 0);
  end
  wait_cycles(400);
  held = writes_accepted - start;
  freed = writes_freed - start_freed;
  check(held == MEM_WR_PENDING, $sformatf("pending full: %0d writes held", held));
  check(freed == MEM_WR_PENDING, $sformatf("pending full: %0d slots freed before B", freed));
  check(u_slave.aw_count - start_aw == MEM_WR_PENDING, $sformatf(
        "pending full: %0d writes on AXI", u_slave.aw_count - start_aw));
  check(trk_mem_wr_valid && !mem_trk_wr_ready, "pending full: next write refused");
  u_slave.freeze_b = 0;
  wait_idle("pending full");
  check_memory("pending full");
  check_counts("pending full");
endtask

// A stream of full-line writes moves a line every two cycles with 100-cycle write responses
task automatic test_write_stream();
  localparam int Lines = 256;
  trk_id_t t;
  int start;
  longint first_cyc;
  longint elapsed;
  bit ok;
  start = writes_accepted;
  u_slave.aw_ready_pct = 100;
  u_slave.w_ready_pct  = 100;
  u_slave.b_lat_min    = 100;
  u_slave.b_lat_max    = 100;
  first_cyc = -1;
  for (int n = 0; n < Lines; n++) begin
    get_trk_bounded(t, ok, "write stream");
    if (!ok) break;
    issue_write(t, test_line(1400 + n), '1, 0);
    if (first_cyc < 0) begin
      first_cyc = cyc;
    end
  end
  while (writes_accepted - start < Lines && cyc - first_cyc < 20 * Lines) @(posedge clk);
  elapsed = cyc - first_cyc;
  check(elapsed <= 2 * Lines + 120, $sformatf(
        "write stream: %0d lines accepted in %0d cycles", Lines, elapsed));
  wait_idle("write stream");
  slave_defaults();
  check_memory("write stream");
  check_counts("write stream");
endtask

task automatic test_errors();
  trk_id_t t;
  for (int n = 0; n < 8; n++) begin
    get_trk(t);
    issue_read(t, err_line(0, n));
  end
  for (int n = 0; n < 4; n++) begin
    get_trk(t);
    issue_write(t, err_line(1, n), '1, 0);
  end
  wait_idle("errors");
  check(exp_rd_err_events == 8, "errors: eight reads with an error beat");
  check(u_slave.writes_with_err == 4, "errors: four writes answered with SLVERR");
  check_memory("errors");
  check_counts("errors");
endtask

// Random traffic over a small set of lines, with random memory timing and errors
bit random_stop;

task automatic random_traffic(int ops, int lines);
  for (int n = 0; n < ops && !random_stop; n++) begin
    int op;
    int pick;
    line_addr_t line;
    trk_id_t t;
    pick = $urandom_range(lines - 1);
    line = (pick == 0) ? err_line(0, 1) : (pick == 1) ? err_line(1, 1) : test_line(2000 + pick);
    op   = $urandom_range(99);
    if (op < 45) begin
      get_trk(t);
      issue_read(t, line);
    end else if (op < 75) begin
      line_be_t be;
      bit poison;
      // Poison only on odd lines, whose writes are all full; combining keeps one poison flag
      // per beat, so a partial write never meets a poisoned one
      poison = pick[0] && ($urandom_range(99) < 30);
      be = (pick[0] || $urandom_range(99) < 50) ? '1 : {$urandom, $urandom};
      get_trk(t);
      issue_write(t, line, be, poison);
    end else if (op < 85) begin
      int cands[$];
      for (int i = 0; i < TRK_ENTRIES; i++) begin
        if (trk_use[i] == T_READ && !rd_dropped[i]) cands.push_back(i);
      end
      if (cands.size() > 0) issue_drop(trk_id_t'(cands[$urandom_range(cands.size()-1)]));
    end else if (op < 90) begin
      int holds;
      holds = 0;
      foreach (hold_busy[l]) holds += int'(hold_busy[l]);
      if (!(hold_busy.exists(line) && hold_busy[line]) && holds < EVICT_SLOTS) begin
        issue_hold(line);
        wait_cycles(1);
      end
    end else if (op < 95) begin
      foreach (hold_active[l]) begin
        if (hold_active[l] && $urandom_range(1)) begin
          issue_cancel(l);
          break;
        end
      end
    end else begin
      wait_cycles($urandom_range(1, 30));
    end
    wait_cycles($urandom_range(0, 2));
  end
endtask

task automatic cancel_all_holds();
  while (hold_q.size() > 0) @(posedge clk);
  wait_cycles(2);
  foreach (hold_active[l]) begin
    if (hold_active[l]) issue_cancel(l);
  end
endtask

task automatic randomize_slave();
  u_slave.ar_ready_pct = $urandom_range(30, 100);
  u_slave.aw_ready_pct = $urandom_range(30, 100);
  u_slave.w_ready_pct  = $urandom_range(30, 100);
  u_slave.r_gap_pct    = $urandom_range(0, 50);
  u_slave.lat_min      = $urandom_range(1, 20);
  u_slave.lat_max      = u_slave.lat_min + $urandom_range(0, 120);
  u_slave.b_lat_min    = $urandom_range(1, 10);
  u_slave.b_lat_max    = u_slave.b_lat_min + $urandom_range(0, 60);
  u_slave.interleave   = $urandom_range(1);
endtask

task automatic test_random(int rounds, int ops);
  for (int r = 0; r < rounds; r++) begin
    randomize_slave();
    random_stop = 0;
    random_traffic(ops, $urandom_range(3, 24));
    cancel_all_holds();
    wait_idle($sformatf("random round %0d", r), 100000);
    check_memory($sformatf("random round %0d", r));
    check_counts($sformatf("random round %0d", r));
    clear_counts();
  end
  slave_defaults();
endtask

// Reset in the middle of traffic, then traffic again
task automatic test_reset_mid();
  randomize_slave();
  random_stop = 0;
  fork
    random_traffic(100000, 12);
  join_none
  wait_cycles(400);
  random_stop = 1;
  do_reset(5);
  disable fork;
  reset_trk_model();
  clear_counts();
  wait_buffers_ready();
  check(!arvalid && !awvalid && !wvalid, "reset in traffic: AXI idle after reset");
  test_random(1, 300);
endtask

initial begin
  passed = 0;
  failed = 0;
  cyc = 0;
  // A falling edge at power-up, so the asynchronous reset takes effect before the first clock
  rst_n = 1'b1;
  #1ns;
  rst_n = 1'b0;
  random_stop = 0;
  b2_idle_inputs();
  slave_defaults();
  reset_trk_model();
  clear_counts();
  b2_reset_ref();
  repeat (4) @(posedge clk);
  do_reset(4);
  wait_buffers_ready();

  test_buf_init();
  test_buf_poison_parity();
  test_buf_conflict();
  test_buf_random(20000, 6);
  test_buf_random(20000, 40);

  test_ar_timing();
  test_read_basic();
  test_outstanding();
  test_stream();
  test_drop_phases();
  test_raw();
  test_waw();
  test_combine();
  test_combine_during_w_stream();
  test_hold();
  test_write_queue_full();
  test_write_pending_full();
  test_write_stream();
  test_errors();
  test_wq_be_check();
  test_md_commit_check();
  test_md_pwt_meta_check();
  test_random(6, 400);
  test_reset_mid();
  test_first_cycle_after_reset();
  check_cover();

  $display("mem_if: %0d passed, %0d failed", passed, failed);
  if (failed != 0) begin
    $fatal(1, "mem_if failed");
  end
  $finish;
end

initial begin
  #2ms;
  $display("mem_if: %0d passed, %0d failed", passed, failed + 1);
  $fatal(1, "mem_if timed out");
end
