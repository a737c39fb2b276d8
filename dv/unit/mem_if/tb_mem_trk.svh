// Tracker-side model of the memory interface testbench: request queues, port drivers,
// reference memory and the checks on every event the memory interface returns

typedef enum int {
  T_IDLE,
  T_READ,
  T_VERIFY,
  T_WRITE
} trk_use_e;

typedef struct {
  trk_id_t    trk;
  line_addr_t line;
} rd_req_t;

typedef struct {
  trk_id_t    slot;
  logic       beat;
  beat_be_t   be;
  logic       poison;
  beat_data_t data;
} fill_t;

typedef struct {
  trk_id_t slot;
  logic    beat;
  bit      verify;
} peek_t;

trk_use_e   trk_use            [TRK_ENTRIES];
line_addr_t trk_line           [TRK_ENTRIES];
bit         rd_dropped         [TRK_ENTRIES];
bit         rd_deferred        [TRK_ENTRIES];
bit         rd_ambiguous       [TRK_ENTRIES];
bit         rd_got_data        [TRK_ENTRIES];
bit         rd_accepted        [TRK_ENTRIES];
bit         rd_err_exp         [TRK_ENTRIES];
beat_data_t rd_exp_data        [TRK_ENTRIES] [2];
bit         rd_exp_poison      [TRK_ENTRIES] [2];
longint     rd_accept_cyc      [TRK_ENTRIES];
beat_data_t slot_data          [TRK_ENTRIES] [2];
bit         slot_poison        [TRK_ENTRIES] [2];
line_be_t   wr_be              [TRK_ENTRIES];
bit         wr_poison          [TRK_ENTRIES];
bit         wr_accepted        [TRK_ENTRIES];
bit         wr_held            [TRK_ENTRIES];
int         fills_left         [TRK_ENTRIES];
beat_data_t peek_data          [TRK_ENTRIES] [2];
bit         peek_poison        [TRK_ENTRIES] [2];
int         peeks_left         [TRK_ENTRIES];

beat_data_t ref_data           [ beat_key_t];
beat_be_t   ref_poison         [ beat_key_t];
bit         hold_active        [line_addr_t];
bit         hold_busy          [line_addr_t];
bit         touched            [line_addr_t];

rd_req_t    rd_q               [          $];
trk_id_t    wr_q               [          $];
trk_id_t    drop_q             [          $];
line_addr_t hold_q             [          $];
line_addr_t cancel_q           [          $];
fill_t      fill_q             [          $];
peek_t      peek_q             [          $];

bit         egr_check_q;
peek_t      egr_check_what_q;

// Counters
int         reads_accepted;
int         reads_done;
int         writes_accepted;
int         writes_freed;
int         drops_sent;
int         exp_rd_err_events;
int         seen_rd_err_events;
int         seen_wr_err_events;
int         seen_perf_read;
int         seen_perf_write;
int         seen_perf_drop;
longint     last_rd_accept_cyc;
longint     last_progress_cyc;

function automatic beat_data_t ref_peek_data(line_addr_t line, logic beat);
  beat_key_t key;
  key = {line, beat};
  return ref_data.exists(key) ? ref_data[key] : init_beat(line, beat);
endfunction

function automatic beat_be_t ref_peek_poison(line_addr_t line, logic beat);
  beat_key_t key;
  key = {line, beat};
  return ref_poison.exists(key) ? ref_poison[key] : '0;
endfunction

function automatic void set_read_expect(trk_id_t t);
  line_addr_t line;
  line = trk_line[t];
  rd_err_exp[t] = read_err_beat(line, 0) || read_err_beat(line, 1);
  for (int b = 0; b < 2; b++) begin
    rd_exp_data[t][b]   = ref_peek_data(line, 1'(b));
    rd_exp_poison[t][b] = (ref_peek_poison(line, 1'(b)) != '0) || read_err_beat(line, 1'(b));
  end
endfunction

// Reads of a line still waiting for data when its line changes can see either value
function automatic void line_changes(line_addr_t line, bit resolve_deferred);
  for (int t = 0; t < TRK_ENTRIES; t++) begin
    if (trk_use[t] == T_READ && trk_line[t] == line && !rd_got_data[t]) begin
      if (rd_deferred[t] && resolve_deferred) begin
        rd_deferred[t] = 0;
        set_read_expect(trk_id_t'(t));
      end else if (!rd_deferred[t]) begin
        rd_ambiguous[t] = 1;
      end
    end
  end
endfunction

// Reference effects, in the order the memory interface treats one cycle: write, hold, cancel, read
function automatic void on_write_accept(trk_id_t t);
  line_addr_t line;
  beat_key_t  key;
  beat_data_t data;
  beat_be_t   poison;
  line = trk_line[t];
  for (int b = 0; b < 2; b++) begin
    key    = {line, 1'(b)};
    data   = ref_peek_data(line, 1'(b));
    poison = ref_peek_poison(line, 1'(b));
    for (int i = 0; i < BE_W; i++) begin
      if (wr_be[t][BE_W*b+i]) begin
        data[8*i+:8] = slot_data[t][b][8*i+:8];
        poison[i]    = slot_poison[t][b];
      end
    end
    ref_data[key]   = data;
    ref_poison[key] = poison;
  end
  touched[line]  = 1;
  wr_accepted[t] = 1;
  writes_accepted++;
  if (hold_active.exists(line) && hold_active[line]) begin
    hold_busy[line] = 0;
  end
  line_changes(line, hold_active.exists(line) && hold_active[line]);
  hold_active[line] = 0;
endfunction

function automatic void on_hold(line_addr_t line);
  line_changes(line, 0);
  hold_active[line] = 1;
endfunction

function automatic void on_cancel(line_addr_t line);
  if (hold_active.exists(line) && hold_active[line]) begin
    hold_active[line] = 0;
    hold_busy[line]   = 0;
    for (int t = 0; t < TRK_ENTRIES; t++) begin
      if (trk_use[t] == T_READ && trk_line[t] == line && rd_deferred[t] && !rd_got_data[t]) begin
        rd_deferred[t] = 0;
        set_read_expect(trk_id_t'(t));
      end
    end
  end
endfunction

function automatic void on_read_accept(trk_id_t t);
  line_addr_t line;
  line = trk_line[t];
  reads_accepted++;
  rd_accepted[t] = 1;
  rd_accept_cyc[t] = cyc;
  last_rd_accept_cyc = cyc;
  touched[line] = 1;
  if (hold_active.exists(line) && hold_active[line]) begin
    rd_deferred[t] = 1;
  end else begin
    set_read_expect(t);
  end
endfunction

// A drop applies to reads accepted before its cycle
function automatic void on_drop(trk_id_t t);
  drops_sent++;
  if (trk_use[t] == T_READ && !rd_got_data[t] && rd_accepted[t] && rd_accept_cyc[t] < cyc) begin
    rd_dropped[t] = 1;
  end
endfunction

// Port drivers and monitors, all on the clock edge with values from before it
always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    trk_mem_rd_valid     <= 1'b0;
    trk_mem_wr_valid     <= 1'b0;
    trk_mem_drop_valid   <= 1'b0;
    evc_mem_hold_valid   <= 1'b0;
    evc_mem_cancel_valid <= 1'b0;
    ing_buf_wr_valid     <= 1'b0;
    egr_buf_rd_valid     <= 1'b0;
    egr_check_q          <= 1'b0;
  end else begin
    // Acceptances
    if (ing_buf_wr_valid && buf_ing_wr_ready) begin
      fills_left[ing_buf_wr.slot]--;
    end
    if (trk_mem_wr_valid && mem_trk_wr_ready) begin
      on_write_accept(trk_mem_wr.trk_id);
    end
    if (evc_mem_hold_valid) begin
      on_hold(evc_mem_hold_line);
    end
    if (evc_mem_cancel_valid) begin
      on_cancel(evc_mem_cancel_line);
    end
    if (trk_mem_rd_valid && mem_trk_rd_ready) begin
      on_read_accept(trk_mem_rd.trk_id);
    end
    if (trk_mem_drop_valid) begin
      on_drop(trk_mem_drop_id);
    end

    // Egress read data, one cycle after acceptance
    if (egr_check_q) begin
      trk_id_t t;
      logic b;
      t = egr_check_what_q.slot;
      b = egr_check_what_q.beat;
      peek_data[t][b] = buf_egr_rdata.data;
      peek_poison[t][b] = buf_egr_rdata.poison;
      if (egr_check_what_q.verify) begin
        if (rd_deferred[t]) begin
          check(0, $sformatf("trk %0d got data while its line was still held", t));
        end else if (!rd_ambiguous[t]) begin
          check(buf_egr_rdata.poison == rd_exp_poison[t][b], $sformatf(
                "trk %0d beat %0d poison %0d expected %0d",
                t,
                b,
                buf_egr_rdata.poison,
                rd_exp_poison[t][b]
                ));
          if (!rd_exp_poison[t][b]) begin
            check(buf_egr_rdata.data == rd_exp_data[t][b], $sformatf(
                  "trk %0d line %h beat %0d data", t, trk_line[t], b));
          end
        end
      end
      peeks_left[t]--;
      if (peeks_left[t] == 0 && trk_use[t] == T_VERIFY) begin
        trk_use[t] = T_IDLE;
      end
    end
    egr_check_q <= egr_buf_rd_valid && buf_egr_rd_ready;
    if (egr_buf_rd_valid && buf_egr_rd_ready) begin
      egr_check_what_q <= peek_q.pop_front();
    end

    // Events from the memory interface
    if (mem_trk_rdata_valid) begin
      trk_id_t t;
      t = mem_trk_rdata.trk_id;
      check(trk_use[t] == T_READ && !rd_got_data[t], $sformatf("rdata for idle trk %0d", t));
      check(!rd_dropped[t], $sformatf("rdata for dropped trk %0d", t));
      check(mem_trk_rd_done_valid && mem_trk_rd_done_id == t, $sformatf(
            "rdata of trk %0d without its done", t));
      if (!rd_deferred[t]) begin
        check(mem_trk_rdata.err == rd_err_exp[t], $sformatf("trk %0d rdata err", t));
      end
      rd_got_data[t] = 1;
    end
    if (mem_trk_rd_done_valid) begin
      trk_id_t t;
      t = mem_trk_rd_done_id;
      check(trk_use[t] == T_READ, $sformatf("done for trk %0d with no read", t));
      check(rd_got_data[t] || rd_dropped[t], $sformatf("trk %0d done without data", t));
      reads_done++;
      last_progress_cyc = cyc;
      if (read_err_beat(trk_line[t], 0) || read_err_beat(trk_line[t], 1)) begin
        exp_rd_err_events++;
      end
      if (rd_got_data[t]) begin
        trk_use[t] = T_VERIFY;
        peeks_left[t] = 2;
        peek_q.push_back('{slot: t, beat: 1'b0, verify: 1'b1});
        peek_q.push_back('{slot: t, beat: 1'b1, verify: 1'b1});
      end else begin
        trk_use[t] = T_IDLE;
      end
    end
    if (mem_trk_wr_held_valid) begin
      trk_id_t t;
      t = mem_trk_wr_held_id;
      check(trk_use[t] == T_WRITE && wr_accepted[t] && !wr_held[t], $sformatf(
            "held for trk %0d unexpected", t));
      wr_held[t] = 1;
    end
    if (mem_trk_wr_free_valid) begin
      trk_id_t t;
      t = mem_trk_wr_free_id;
      check(trk_use[t] == T_WRITE && wr_held[t], $sformatf("free for trk %0d unexpected", t));
      writes_freed++;
      last_progress_cyc = cyc;
      trk_use[t] = T_IDLE;
    end
    if (mem_ras_err.hit[ERR_AXI_RD]) begin
      seen_rd_err_events++;
      check(mem_ras_err.line_addr[LINE_ADDR_W-1-:4] == READ_ERR_TAG, $sformatf(
            "read error logged for line %h", mem_ras_err.line_addr));
    end
    // Write errors have their own source, so one in the same cycle as a read error keeps its line
    if (mem_wr_ras_err.hit[ERR_AXI_WR]) begin
      seen_wr_err_events++;
      check(write_err_line(mem_wr_ras_err.line_addr), $sformatf(
            "write error logged for line %h", mem_wr_ras_err.line_addr));
    end
    check((mem_ras_err.hit & ~(1 << ERR_AXI_RD)) == '0, "read source logs only read errors");
    check((mem_wr_ras_err.hit & ~(1 << ERR_AXI_WR)) == '0, "write source logs only write errors");
    seen_perf_read += int'(mem_perf[PERF_MEM_READ]);
    seen_perf_write += int'(mem_perf[PERF_MEM_WRITE]);
    seen_perf_drop += int'(mem_perf[PERF_SPEC_DROP]);
    if (mem_dir_meta_valid) begin
      check(0, "directory metadata valid in SF");
    end

    // Next requests
    if (!trk_mem_rd_valid || mem_trk_rd_ready) begin
      trk_mem_rd_valid <= 1'b0;
      if (rd_q.size() > 0) begin
        rd_req_t r;
        r = rd_q.pop_front();
        trk_mem_rd_valid <= 1'b1;
        trk_mem_rd <= '{trk_id: r.trk, line_addr: r.line, spec: 1'b1, meta_only: 1'b0};
      end
    end
    if (!trk_mem_wr_valid || mem_trk_wr_ready) begin
      trk_mem_wr_valid <= 1'b0;
      if (wr_q.size() > 0 && fills_left[wr_q[0]] == 0) begin
        trk_id_t t;
        t = wr_q.pop_front();
        trk_mem_wr_valid <= 1'b1;
        trk_mem_wr <= '{
            trk_id: t,
            line_addr: trk_line[t],
            be: wr_be[t],
            meta_valid: 1'b0,
            meta_only: 1'b0,
            meta: META_W'($urandom)
        };
      end
    end
    trk_mem_drop_valid <= 1'b0;
    if (drop_q.size() > 0) begin
      trk_mem_drop_valid <= 1'b1;
      trk_mem_drop_id <= drop_q.pop_front();
    end
    evc_mem_hold_valid <= 1'b0;
    if (hold_q.size() > 0) begin
      evc_mem_hold_valid <= 1'b1;
      evc_mem_hold_line  <= hold_q.pop_front();
    end
    evc_mem_cancel_valid <= 1'b0;
    if (cancel_q.size() > 0) begin
      evc_mem_cancel_valid <= 1'b1;
      evc_mem_cancel_line  <= cancel_q.pop_front();
    end
    if (!ing_buf_wr_valid || buf_ing_wr_ready) begin
      ing_buf_wr_valid <= 1'b0;
      if (fill_q.size() > 0) begin
        fill_t f;
        f = fill_q.pop_front();
        ing_buf_wr_valid <= 1'b1;
        ing_buf_wr <= '{slot: f.slot, beat: f.beat, be: f.be, poison: f.poison, data: f.data};
      end
    end
    if (!egr_buf_rd_valid || buf_egr_rd_ready) begin
      egr_buf_rd_valid <= 1'b0;
      if (peek_q.size() > 0) begin
        peek_t p;
        p = peek_q[0];
        egr_buf_rd_valid <= 1'b1;
        egr_buf_rd <= '{slot: p.slot, beat: p.beat};
      end
    end
  end
end

// Requests, as a tracker would make them

function automatic void reset_trk_model();
  for (int t = 0; t < TRK_ENTRIES; t++) begin
    trk_use[t]    = T_IDLE;
    fills_left[t] = 0;
    peeks_left[t] = 0;
  end
  rd_q.delete();
  wr_q.delete();
  drop_q.delete();
  hold_q.delete();
  cancel_q.delete();
  fill_q.delete();
  peek_q.delete();
  hold_active.delete();
  hold_busy.delete();
endfunction

function automatic void issue_read(trk_id_t t, line_addr_t line);
  trk_use[t]      = T_READ;
  trk_line[t]     = line;
  rd_dropped[t]   = 0;
  rd_deferred[t]  = 0;
  rd_ambiguous[t] = 0;
  rd_got_data[t]  = 0;
  rd_accepted[t]  = 0;
  rd_q.push_back('{trk: t, line: line});
endfunction

function automatic void fill_slot(trk_id_t t, beat_data_t d0, beat_data_t d1, bit poison);
  slot_data[t][0]   = d0;
  slot_data[t][1]   = d1;
  slot_poison[t][0] = poison;
  slot_poison[t][1] = poison;
  fills_left[t]     = 2;
  fill_q.push_back('{slot: t, beat: 1'b0, be: '1, poison: poison, data: d0});
  fill_q.push_back('{slot: t, beat: 1'b1, be: '1, poison: poison, data: d1});
endfunction

function automatic void issue_write(trk_id_t t, line_addr_t line, line_be_t be, bit poison);
  trk_use[t]     = T_WRITE;
  trk_line[t]    = line;
  wr_be[t]       = be;
  wr_poison[t]   = poison;
  wr_accepted[t] = 0;
  wr_held[t]     = 0;
  fill_slot(t, rand_beat(), rand_beat(), poison);
  wr_q.push_back(t);
endfunction

function automatic void issue_drop(trk_id_t t);
  drop_q.push_back(t);
endfunction

// One placeholder per line, from the request until it is cancelled or replaced
function automatic void issue_hold(line_addr_t line);
  hold_busy[line] = 1;
  hold_q.push_back(line);
endfunction

function automatic void issue_cancel(line_addr_t line);
  cancel_q.push_back(line);
endfunction

function automatic void issue_peek(trk_id_t t);
  peeks_left[t] = 2;
  peek_q.push_back('{slot: t, beat: 1'b0, verify: 1'b0});
  peek_q.push_back('{slot: t, beat: 1'b1, verify: 1'b0});
endfunction

function automatic int free_trk();
  int cands[$];
  for (int t = 0; t < TRK_ENTRIES; t++) begin
    if (trk_use[t] == T_IDLE) cands.push_back(t);
  end
  if (cands.size() == 0) return -1;
  return cands[$urandom_range(cands.size()-1)];
endfunction

function automatic bit model_idle();
  for (int t = 0; t < TRK_ENTRIES; t++) begin
    if (trk_use[t] != T_IDLE) return 0;
  end
  return rd_q.size() == 0 && wr_q.size() == 0 && drop_q.size() == 0 && hold_q.size() == 0 &&
      cancel_q.size() == 0 && fill_q.size() == 0 && peek_q.size() == 0;
endfunction

task automatic wait_cycles(int n);
  repeat (n) @(posedge clk);
endtask

// Waits until every request has finished, or fails after the timeout
task automatic wait_idle(string what, int timeout = 20000);
  int waited;
  waited = 0;
  while (!(model_idle() && u_slave.idle() && !trk_mem_rd_valid && !trk_mem_wr_valid &&
           !ing_buf_wr_valid && !egr_buf_rd_valid) && waited < timeout) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(4);
  check(waited < timeout, $sformatf("%s: traffic drains", what));
  if (waited >= timeout) begin
    for (int t = 0; t < TRK_ENTRIES; t++) begin
      if (trk_use[t] != T_IDLE) begin
        $display("  trk %0d still %s line %h", t, trk_use[t].name(), trk_line[t]);
      end
    end
  end
endtask

// Slave memory against the reference, for every line touched
task automatic check_memory(string what);
  int bad;
  bad = 0;
  foreach (touched[line]) begin
    for (int b = 0; b < 2; b++) begin
      if (u_slave.peek_data(
              line, 1'(b)
          ) != ref_peek_data(
              line, 1'(b)
          ) || u_slave.peek_poison(
              line, 1'(b)
          ) != ref_peek_poison(
              line, 1'(b)
          )) begin
        bad++;
        if (bad < 5) begin
          $display("  line %h beat %0d memory %h/%h reference %h/%h", line, b, u_slave.peek_data(
                   line, 1'(b)), u_slave.peek_poison(line, 1'(b)), ref_peek_data(line, 1'(b)),
                   ref_peek_poison(line, 1'(b)));
        end
      end
    end
  end
  check(bad == 0, $sformatf("%s: memory matches the reference", what));
endtask

task automatic check_counts(string what);
  check(seen_rd_err_events == exp_rd_err_events, $sformatf(
        "%s: %0d read error logs, expected %0d", what, seen_rd_err_events, exp_rd_err_events));
  check(seen_wr_err_events == u_slave.writes_with_err, $sformatf(
        "%s: %0d write error logs, memory answered %0d",
        what,
        seen_wr_err_events,
        u_slave.writes_with_err
        ));
  check(seen_perf_read == u_slave.ar_count, $sformatf(
        "%s: read count %0d, memory saw %0d", what, seen_perf_read, u_slave.ar_count));
  check(seen_perf_write == u_slave.aw_count, $sformatf(
        "%s: write count %0d, memory saw %0d", what, seen_perf_write, u_slave.aw_count));
  check(seen_perf_drop == drops_sent, $sformatf(
        "%s: drop count %0d, sent %0d", what, seen_perf_drop, drops_sent));
  check(reads_done == reads_accepted, $sformatf(
        "%s: %0d reads done of %0d", what, reads_done, reads_accepted));
  check(writes_freed == writes_accepted, $sformatf(
        "%s: %0d writes freed of %0d", what, writes_freed, writes_accepted));
endtask

function automatic void clear_counts();
  reads_accepted = 0;
  reads_done = 0;
  writes_accepted = 0;
  writes_freed = 0;
  drops_sent = 0;
  exp_rd_err_events = 0;
  seen_rd_err_events = 0;
  seen_wr_err_events = 0;
  seen_perf_read = 0;
  seen_perf_write = 0;
  seen_perf_drop = 0;
  u_slave.ar_count = 0;
  u_slave.aw_count = 0;
  u_slave.writes_with_err = 0;
  u_slave.reads_with_err = 0;
  u_slave.r_beats = 0;
  u_slave.ar_lines.delete();
  u_slave.aw_lines.delete();
endfunction

// Slave knobs back to a plain fast memory
function automatic void slave_defaults();
  u_slave.ar_ready_pct = 100;
  u_slave.aw_ready_pct = 100;
  u_slave.w_ready_pct = 100;
  u_slave.r_gap_pct = 0;
  u_slave.lat_min = 4;
  u_slave.lat_max = 12;
  u_slave.b_lat_min = 2;
  u_slave.b_lat_max = 10;
  u_slave.interleave = 0;
  u_slave.freeze_ar = 0;
  u_slave.freeze_aw = 0;
  u_slave.freeze_r = 0;
  u_slave.freeze_b = 0;
  u_slave.hold_second_beat = 0;
endfunction

function automatic int count_line(line_addr_t lines[$], line_addr_t line);
  int n;
  n = 0;
  foreach (lines[i]) begin
    if (lines[i] == line) n++;
  end
  return n;
endfunction
