// Top-level streaming tests: power-of-two strides, and reads with writebacks in flight
`include "wf_tb_dispatch.svh"

module wf_tb_stream_tests
  import wf_pkg::*;
  import wf_tb_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  localparam int STRIDE_REQS = 96;
  localparam int STRIDE_WINDOW = 64;
  localparam int WB_LINES = 128;
  localparam int WB_WINDOW = 3000;
  localparam int RW_IO_READS = 150;
  localparam int RW_MIN_VICTIMS = 200;
  localparam int RW_MIN_OVERLAPS = 20;
  localparam int WB_LEAD = 200;
  localparam int WB_SETTLE = 300;
  localparam int WB_READS_PER_AGENT = 5;
  localparam int WB_READS_ASKED_MIN = 64;

  `include "wf_tb_helpers.svh"

  // Line n of a stream at a byte stride, all in this slice
  function automatic line_addr_t stride_line(int n, longint stride, longint base);
    addr_t pa;
    pa = addr_t'(base + longint'(n) * stride);
    pa[SLICE_LSB+:SLICE_W] = slice_id_t'(knob_slice);
    return pa[ADDR_W-1:LINE_OFS_W];
  endfunction

  // Reads of uncached lines at an 8 KB stride, one per cycle. Every such line falls in one
  // residue of the set index, so the stream shows whether the directory banks share it.
  task automatic t_stride(longint stride, string name, output string reason);
    longint first_lookup;
    int accepted;
    int started;
    int looked_up;
    int reads;
    real accept_rate;
    real start_rate;
    real lookup_rate;
    real read_rate;
    real pass_rate;
    logic [31:0] passes_before;
    logic [31:0] passes_after;
    longint pass_start;
    longint pass_cycles;
    reason = "";
    for (int n = 0; n < STRIDE_REQS; n++)
      push_req(n % NUM_CACHE_AGENTS, REQ_READ_SHARED, stride_line(n, stride, 64'h4000_0000),
               tb_cycle);

    first_lookup = -1;
    while (first_lookup < 0) begin
      @(posedge clk);
      if (tb_top.fab_home_req_valid) first_lookup = tb_cycle;
    end
    wait_cycles(8);

    // DIR_PASS is read over APB at both ends of the window. The two reads take equally long, so
    // the cycles between their starts are the cycles whose passes the difference counts.
    pass_start = tb_cycle;
    reg_read(reg_evt(int'(PERF_DIR_PASS)), passes_before);
    accepted = 0;
    started = 0;
    looked_up = 0;
    reads = 0;
    for (int c = 0; c < STRIDE_WINDOW; c++) begin
      @(posedge clk);
      if (tb_top.fab_home_req_valid) accepted++;
      if (tb_top.home_fab_retry_valid && tb_top.fab_home_retry_ready &&
          tb_top.home_fab_retry.opcode == RTY_RETRY_ACK)
        accepted--;
      if (tb_top.u_dut.trk_dir_req_valid && tb_top.u_dut.dir_trk_req_ready) started++;
      if (tb_top.u_bw_counters.first_result()) looked_up++;
      if (tb_top.home_axi_arvalid && tb_top.axi_home_arready) reads++;
    end
    pass_cycles = tb_cycle - pass_start;
    reg_read(reg_evt(int'(PERF_DIR_PASS)), passes_after);
    pass_rate = real'(passes_after - passes_before) / real'(pass_cycles);
    accept_rate = real'(accepted) / real'(STRIDE_WINDOW);
    start_rate  = real'(started) / real'(STRIDE_WINDOW);
    lookup_rate = real'(looked_up) / real'(STRIDE_WINDOW);
    read_rate   = real'(reads) / real'(STRIDE_WINDOW);
    wait_idle();
    $display(
        "MEASURE %s %0.2f requests accepted, %0.2f lookups started, %0.2f looked up (first directory result of each request), %0.2f directory passes (DIR_PASS) and %0.2f AXI reads per cycle over %0d cycles (target 1)",
        name, accept_rate, start_rate, lookup_rate, pass_rate, read_rate, STRIDE_WINDOW);

    // An MD miss takes a second directory pass when its metadata returns, so MD starts fewer
    // new lookups than passes. Its run checks the pass count from DIR_PASS, every request
    // accepted and each uncached read on AR at once.
    if (tb_variant_md != 0) begin
      tb_check(accept_rate >= 1.0 && pass_rate >= 1.0 && read_rate >= 1.0, $sformatf(
               "%s missed: %0.2f accepted, %0.2f passes, %0.2f AXI reads per cycle", name,
               accept_rate, pass_rate, read_rate));
      if (accept_rate < 1.0 || pass_rate < 1.0 || read_rate < 1.0)
        reason = $sformatf(
            "target missed: %0.2f accepted, %0.2f passes, %0.2f AXI reads per cycle, target 1",
            accept_rate, pass_rate, read_rate);
      return;
    end
    tb_check(accept_rate >= 1.0 && start_rate >= 1.0 && lookup_rate >= 1.0,
             $sformatf("%s missed: %0.2f accepted, %0.2f started, %0.2f looked up per cycle", name,
                       accept_rate, start_rate, lookup_rate));
    if (accept_rate < 1.0 || start_rate < 1.0 || lookup_rate < 1.0)
      reason = $sformatf(
          "target missed: %0.2f accepted, %0.2f started, %0.2f lookups per cycle, target 1",
          accept_rate, start_rate, lookup_rate);
  endtask

  // Reads of fresh lines keep the memory interface's 64 reads in flight with a 100-cycle memory
  // while the agents write back dirty lines, one Victim every two cycles in all. DAT toward the
  // agents must stay 95% busy, as it does without the writebacks, and AXI W must carry the
  // Victims' lines at the rate they come.
  task automatic t_dat_busy_wb(output string reason);
    line_addr_t dirty[NUM_CACHE_AGENTS][$];
    longint start;
    longint window_start;
    longint busy;
    longint w_beats;
    longint reads_open_sum;
    int first_rec;
    int victims_in;
    int victims_issued;
    int reads_asked_min;
    int reads_open_min;
    real ratio;
    real write_rate;
    reason = "";

    // every agent takes its own lines Modified
    for (int a = 0; a < NUM_CACHE_AGENTS; a++)
      for (int i = 0; i < WB_LINES; i++) begin
        line_addr_t l;
        l = make_line(1500 + (a * WB_LINES + i) % 400, 40 + (a * WB_LINES + i) / 400);
        dirty[a].push_back(l);
        push_req(a, REQ_READ_UNIQUE, l, tb_cycle);
        push_cmd(a, CMD_STORE, l, tb_cycle);
      end
    wait_idle();
    tb_top.wait_axi_quiet();
    for (int a = 0; a < NUM_CACHE_AGENTS; a++)
      for (int i = 0; i < dirty[a].size(); i++)
        tb_check(state_of(a, dirty[a][i]) == GS_M, $sformatf(
                 "target_dat_busy_wb: agent %0d does not hold line %h Modified", a, dirty[a][i]));

    // Each agent keeps WB_READS_PER_AGENT reads open, its Victims not counted, and the stream
    // has enough reads for one per cycle over the window, twice what DAT can carry.
    first_rec = req_log.size();
    knob_rnd_reqs = WB_WINDOW / NUM_CACHE_AGENTS;
    start = tb_cycle + WB_LEAD;
    for (int a = 0; a < NUM_CACHE_AGENTS; a++)
      for (int i = 0; i < dirty[a].size(); i++)
        push_cmd(a, CMD_EVICT, dirty[a][i], start + 2 * (i * NUM_CACHE_AGENTS + a));

    while (tb_cycle < start + WB_SETTLE) @(posedge clk);
    window_start = tb_cycle;
    busy = 0;
    w_beats = 0;
    victims_in = 0;
    reads_asked_min = 1000;
    reads_open_min = 1000;
    reads_open_sum = 0;
    tb_top.u_bw_counters.clear();
    tb_top.u_bw_counters.counting = 1;
    for (int c = 0; c < WB_WINDOW; c++) begin
      int asked;
      @(posedge clk);
      if (tb_top.home_fab_dat_valid) busy++;
      if (tb_top.home_axi_wvalid && tb_top.axi_home_wready) w_beats++;
      if (tb_top.fab_home_req_valid && tb_top.fab_home_req.opcode == REQ_VICTIM_DIRTY) victims_in++;
      asked = 0;
      for (int a = 0; a < NUM_CACHE_AGENTS; a++)
        asked += agent_outstanding[a] - agent_victims_open[a];
      if (asked < reads_asked_min) reads_asked_min = asked;
      if (tb_top.u_mem.reads_open < reads_open_min) reads_open_min = tb_top.u_mem.reads_open;
      reads_open_sum += tb_top.u_mem.reads_open;
    end
    tb_top.u_bw_counters.counting = 0;

    victims_issued = 0;
    for (int r = first_rec; r < req_log.size(); r++)
      if (req_log[r].opcode == REQ_VICTIM_DIRTY && req_log[r].issue_cycle >= window_start &&
          req_log[r].issue_cycle < window_start + WB_WINDOW)
        victims_issued++;

    ratio = 100.0 * real'(busy) / real'(WB_WINDOW);
    write_rate = real'(w_beats) / 2.0 / real'(WB_WINDOW);
    $display(
        "MEASURE target_dat_busy_wb %0.1f%% of %0d cycles with DAT valid (target 95%%), %0.3f lines written per cycle (target 0.475)",
        ratio, WB_WINDOW, write_rate);
    $display(
        "MEASURE target_dat_busy_wb stimulus: %0d dirty Victims issued by the agents, %0d taken at the REQ port, reads asked at least %0d",
        victims_issued, victims_in, reads_asked_min);
    $display("MEASURE target_dat_busy_wb reads open at memory: at least %0d, mean %0.1f",
             reads_open_min, real'(reads_open_sum) / real'(WB_WINDOW));
    tb_top.u_bw_counters.report("target_dat_busy_wb");

    // the stimulus must ask for the full rate, or the figures say nothing about the slice
    tb_check(victims_issued >= WB_WINDOW / 2 - 1, $sformatf(
             "target_dat_busy_wb: the agents issued only %0d dirty Victims in the window",
             victims_issued));
    tb_check(reads_asked_min >= WB_READS_ASKED_MIN, $sformatf(
             "target_dat_busy_wb: the agents asked for only %0d reads at one point of the window",
             reads_asked_min));

    tb_check(ratio >= 95.0, $sformatf("target_dat_busy_wb missed: DAT busy %0.1f%%", ratio));
    tb_check(write_rate >= 0.475, $sformatf(
             "target_dat_busy_wb missed: %0.3f lines written per cycle", write_rate));
    if (ratio < 95.0 || write_rate < 0.475)
      reason = $sformatf(
          "target missed: DAT busy %0.1f%%, target 95%%, %0.3f lines written per cycle, target 0.475",
          ratio, write_rate);
    wait_idle();
  endtask

  // Port counts of the read and write mix
  int rw_writes_open[line_addr_t];
  line_addr_t rw_write_line[int];
  bit rw_watch;
  longint rw_req_cycles;
  longint rw_reads;
  longint rw_reads_over_write;
  longint rw_dirty_victims;
  longint rw_io_reads;

  initial rw_watch = 0;

  always @(posedge clk) begin
    if (rst_n && rw_watch) begin
      if (tb_top.axi_home_bvalid && tb_top.home_axi_bready &&
          rw_write_line.exists(int'(tb_top.axi_home_bid))) begin
        rw_writes_open[rw_write_line[int'(tb_top.axi_home_bid)]]--;
        rw_write_line.delete(int'(tb_top.axi_home_bid));
      end
      // data writes only, MD also writes metadata alone
      if (tb_top.home_axi_awvalid && tb_top.axi_home_awready && tb_top.home_axi_awlen == 8'd1) begin
        line_addr_t l;
        l = tb_top.home_axi_awaddr[ADDR_W-1:LINE_OFS_W];
        rw_write_line[int'(tb_top.home_axi_awid)] = l;
        if (!rw_writes_open.exists(l)) rw_writes_open[l] = 0;
        rw_writes_open[l]++;
      end
      if (tb_top.fab_home_req_valid) begin
        line_addr_t l;
        l = tb_top.fab_home_req.addr[ADDR_W-1:LINE_OFS_W];
        rw_req_cycles++;
        if (tb_top.fab_home_req.opcode inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_IO_READ}) begin
          rw_reads++;
          if (rw_writes_open.exists(l) && rw_writes_open[l] > 0) rw_reads_over_write++;
        end
        if (tb_top.fab_home_req.opcode == REQ_VICTIM_DIRTY) rw_dirty_victims++;
        if (tb_top.fab_home_req.opcode == REQ_IO_READ) rw_io_reads++;
      end
    end
  end

  // Reads and dirty Victims of a few lines at the full request rate. The caching agents run their
  // random traffic (reads, stores and Victims) and the two I/O agents read the same lines. Every
  // read is checked against the last value written, and the memory model answers a read that
  // overlaps a write of its line with the old or the new contents at random, so a read let past
  // the write shows up as stale data about every other time.
  task automatic t_random_rw_mix(string name, output string reason);
    longint start;
    int io_issued[NUM_IO_AGENTS];
    int io_done;
    real req_rate;
    reason = "";
    rw_req_cycles = 0;
    rw_reads = 0;
    rw_reads_over_write = 0;
    rw_dirty_victims = 0;
    rw_io_reads = 0;
    rw_writes_open.delete();
    rw_write_line.delete();
    rw_watch = 1;
    start = tb_cycle;

    // I/O reads beside the caching traffic, two in flight per agent
    foreach (io_issued[i]) io_issued[i] = 0;
    io_done = 0;
    while (!io_done) begin
      @(posedge clk);
      io_done = 1;
      for (int i = 0; i < NUM_IO_AGENTS; i++) begin
        if (io_issued[i] >= RW_IO_READS) continue;
        io_done = 0;
        if (agent_outstanding[IO_AGENT_BASE+i] < 2 && agent_cmd_q[IO_AGENT_BASE+i].size() == 0) begin
          push_req(IO_AGENT_BASE + i, REQ_IO_READ, random_line($urandom_range(knob_rnd_lines - 1)),
                   tb_cycle);
          io_issued[i]++;
        end
      end
    end
    while (!tb_idle() || tb_completions == 0) @(posedge clk);
    tb_top.wait_axi_quiet();
    rw_watch = 0;

    req_rate = real'(rw_req_cycles) / real'(tb_cycle - start);
    $display(
        "MEASURE %s %0d reads (%0d I/O) and %0d dirty Victims in %0d cycles, REQ busy %0.2f, %0d reads arrived with a write of their line in flight, %0d AXI reads met one",
        name, rw_reads, rw_io_reads, rw_dirty_victims, tb_cycle - start, req_rate,
        rw_reads_over_write, tb_top.u_mem.reads_over_write);
    tb_check(rw_dirty_victims >= RW_MIN_VICTIMS, $sformatf(
             "%s: only %0d dirty Victims", name, rw_dirty_victims));
    tb_check(rw_io_reads >= NUM_IO_AGENTS * RW_IO_READS, $sformatf(
             "%s: only %0d I/O reads", name, rw_io_reads));
    tb_check(rw_reads_over_write >= RW_MIN_OVERLAPS, $sformatf(
             "%s: only %0d reads arrived while a write of their line was in flight", name,
             rw_reads_over_write));
  endtask

  function automatic bit owns(string name);
    return name inside {"stride_8k", "target_dat_busy_wb", "random_rw_mix"};
  endfunction

  function automatic bit configure(string name);
    if (!owns(name)) return 0;
    case (name)
      "stride_8k": begin
        knobs_fixed_latency(10);
        knob_fab_dat_depth = 63;
      end
      "target_dat_busy_wb": begin
        knob_en_victim = 1;
        knob_fab_delay_min = 1;
        knob_fab_delay_max = 1;
        knob_fab_dat_depth = 63;
        knob_fab_snp_depth = 16;
        knob_fab_rsp_depth = 16;
        knob_axi_fixed_lat = 100;
        knob_axi_b_lat = 100;
        knob_rnd_reqs = 0;
        knob_rnd_fresh = 1;
        knob_rnd_ru_pct = 0;
        knob_rnd_max_out = WB_READS_PER_AGENT;
        knob_rnd_out_reads = 1;
        knob_rnd_gap_max = 0;
        knob_watchdog = 20000;
      end
      "random_rw_mix": begin
        knob_en_victim = 1;
        knob_rnd_reqs = 120;
        knob_rnd_lines = 6;
        knob_rnd_ru_pct = 50;
        knob_rnd_store_pct = 60;
        knob_rnd_evict_pct = 60;
        knob_rnd_max_out = 6;
        knob_rnd_gap_max = 0;
        knob_fab_delay_max = 4;
      end
      default: ;
    endcase
    return 1;
  endfunction

  task automatic run(string name, output string reason);
    reason = "";
    case (name)
      "stride_8k": t_stride(8192, name, reason);
      "target_dat_busy_wb": t_dat_busy_wb(reason);
      "random_rw_mix": t_random_rw_mix(name, reason);
      default: reason = $sformatf("unknown test %s", name);
    endcase
  endtask

  // Dispatch
  `WF_TB_DISPATCH(owns(tb_test_name))

endmodule
