// Top-level streaming tests: power-of-two strides and reads with writebacks in flight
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
      if (tb_top.u_dut.dir_res_valid) looked_up++;
      if (tb_top.home_axi_arvalid && tb_top.axi_home_arready) reads++;
    end
    accept_rate = real'(accepted) / real'(STRIDE_WINDOW);
    start_rate  = real'(started) / real'(STRIDE_WINDOW);
    lookup_rate = real'(looked_up) / real'(STRIDE_WINDOW);
    read_rate   = real'(reads) / real'(STRIDE_WINDOW);
    wait_idle();
    $display(
        "MEASURE %s %0.2f requests accepted, %0.2f lookups started, %0.2f directory results and %0.2f AXI reads per cycle over %0d cycles (target 1)",
        name, accept_rate, start_rate, lookup_rate, read_rate, STRIDE_WINDOW);

    // An MD miss decides in a second directory pass when its metadata returns, and that pass is
    // not seen at the ports. From there the MD run checks what the specification gives (every
    // request accepted, each uncached read on AR at once), and it fails because one pass per
    // cycle cannot be shown.
    if (tb_variant_md != 0) begin
      tb_check(accept_rate >= 1.0 && read_rate >= 1.0, $sformatf(
               "%s missed: %0.2f accepted, %0.2f AXI reads per cycle", name, accept_rate, read_rate));
      if (accept_rate < 1.0 || read_rate < 1.0)
        reason = $sformatf("target missed: %0.2f accepted, %0.2f AXI reads per cycle, target 1",
                           accept_rate, read_rate);
      else
        reason = $sformatf(
            "one directory pass per cycle is not observable at the MD slice's ports (%0.2f accepted, %0.2f AXI reads per cycle)",
            accept_rate, read_rate);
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

  function automatic bit owns(string name);
    return name inside {"stride_8k", "target_dat_busy_wb"};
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
      default: ;
    endcase
    return 1;
  endfunction

  task automatic run(string name, output string reason);
    reason = "";
    case (name)
      "stride_8k": t_stride(8192, name, reason);
      "target_dat_busy_wb": t_dat_busy_wb(reason);
      default: reason = $sformatf("unknown test %s", name);
    endcase
  endtask

endmodule
