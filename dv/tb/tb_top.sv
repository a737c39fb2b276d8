// Top-level testbench of the home slice
module tb_top
  import wf_pkg::*;
  import wf_tb_pkg::*;
#(
`ifdef WF_VARIANT_MD
    parameter int VARIANT = 1
`else
    parameter int VARIANT = 0
`endif
);

  // The variant comes from -GVARIANT=<0|1> or +define+WF_VARIANT_MD
  localparam variant_e TB_VARIANT = (VARIANT != 0) ? VAR_MD : VAR_SF;

  logic clk;
  logic rst_n;
  slice_id_t slice_id;
  logic final_check;

  // Fabric
  logic fab_home_req_valid;
  req_msg_t fab_home_req;
  logic [NUM_CLS-1:0] home_fab_req_crd;
  logic fab_home_rsp_valid;
  rsp_msg_t fab_home_rsp;
  logic home_fab_rsp_crd;
  logic fab_home_dat_valid;
  dat_msg_t fab_home_dat;
  logic home_fab_dat_crd;
  logic home_fab_snp_valid;
  snp_msg_t home_fab_snp;
  logic fab_home_snp_crd;
  logic home_fab_rsp_valid;
  rsp_msg_t home_fab_rsp;
  logic fab_home_rsp_crd;
  logic home_fab_dat_valid;
  dat_msg_t home_fab_dat;
  logic fab_home_dat_crd;
  logic home_fab_retry_valid;
  retry_msg_t home_fab_retry;
  logic fab_home_retry_ready;

  // AXI
  logic home_axi_arvalid;
  logic axi_home_arready;
  logic [AXI_ID_W-1:0] home_axi_arid;
  logic [AXI_ADDR_W-1:0] home_axi_araddr;
  logic [7:0] home_axi_arlen;
  logic [2:0] home_axi_arsize;
  logic [1:0] home_axi_arburst;
  logic [3:0] home_axi_arcache;
  logic [2:0] home_axi_arprot;
  logic axi_home_rvalid;
  logic home_axi_rready;
  logic [AXI_ID_W-1:0] axi_home_rid;
  logic [AXI_DATA_W-1:0] axi_home_rdata;
  logic [1:0] axi_home_rresp;
  logic axi_home_rlast;
  logic [AXI_RUSER_W-1:0] axi_home_ruser;
  logic home_axi_awvalid;
  logic axi_home_awready;
  logic [AXI_ID_W-1:0] home_axi_awid;
  logic [AXI_ADDR_W-1:0] home_axi_awaddr;
  logic [7:0] home_axi_awlen;
  logic [2:0] home_axi_awsize;
  logic [1:0] home_axi_awburst;
  logic [3:0] home_axi_awcache;
  logic [2:0] home_axi_awprot;
  logic [AXI_AWUSER_W-1:0] home_axi_awuser;
  logic home_axi_wvalid;
  logic axi_home_wready;
  logic [AXI_DATA_W-1:0] home_axi_wdata;
  logic [AXI_STRB_W-1:0] home_axi_wstrb;
  logic home_axi_wlast;
  logic [AXI_WUSER_W-1:0] home_axi_wuser;
  logic axi_home_bvalid;
  logic home_axi_bready;
  logic [AXI_ID_W-1:0] axi_home_bid;
  logic [1:0] axi_home_bresp;

  // APB
  logic apb_home_psel;
  logic apb_home_penable;
  logic apb_home_pwrite;
  logic [APB_ADDR_W-1:0] apb_home_paddr;
  logic [APB_DATA_W-1:0] apb_home_pwdata;
  logic [APB_DATA_W-1:0] home_apb_prdata;
  logic home_apb_pready;
  logic home_apb_pslverr;
  logic home_irq;

  // Clock and cycle count
  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) tb_cycle <= tb_cycle + 1;

  // Clock edges since rst_n rose; the slice is out of reset after the second
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tb_rst_edges <= 0;
    else if (tb_rst_edges < 2) tb_rst_edges <= tb_rst_edges + 1;
  end

  wf_home #(
      .VARIANT(TB_VARIANT)
  ) u_dut (
      .*
  );

  wf_tb_fabric u_fabric (
      .*
  );

  for (genvar a = 0; a < NUM_CACHE_AGENTS; a++) begin : g_cache
    wf_tb_cache_agent u_agent (
        .clk     (clk),
        .rst_n   (rst_n),
        .agent_id(a)
    );
  end

  for (genvar a = 0; a < NUM_IO_AGENTS; a++) begin : g_io
    wf_tb_io_agent u_agent (
        .clk     (clk),
        .rst_n   (rst_n),
        .agent_id(IO_AGENT_BASE + a)
    );
  end

  wf_tb_axi_mem u_mem (
      .*
  );

  wf_tb_apb u_apb (
      .*
  );

  wf_tb_monitor #(
      .VARIANT(TB_VARIANT)
  ) u_mon (
      .dir_res_valid    (u_dut.dir_res_valid),
      .dir_res          (u_dut.dir_res),
      .dir_res_prov     (u_dut.dir_res_prov),
      .dir_confirm_valid(u_dut.dir_confirm_valid),
      .dir_confirm_id   (u_dut.dir_confirm_id),
      .*
  );

  wf_tb_tests u_tests (
      .clk  (clk),
      .rst_n(rst_n)
  );

  wf_tb_admit_tests u_admit (
      .clk  (clk),
      .rst_n(rst_n)
  );

  wf_tb_md_install_tests u_md_install (
      .clk  (clk),
      .rst_n(rst_n)
  );

  wf_tb_bw_counters u_bw_counters (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Plusargs
  string test_name;

  `define WF_TB_KNOB(NAME) void'($value$plusargs(`"NAME=%d`", knob_``NAME));

  function automatic void read_knobs();
    `WF_TB_KNOB(seed)
    `WF_TB_KNOB(watchdog)
    `WF_TB_KNOB(max_cycles)
    `WF_TB_KNOB(verbose)
    `WF_TB_KNOB(slice)
    `WF_TB_KNOB(chk_reset_edge)
    `WF_TB_KNOB(en_upgrade)
    `WF_TB_KNOB(en_victim)
    `WF_TB_KNOB(en_atomic)
    `WF_TB_KNOB(en_io)
    `WF_TB_KNOB(fab_delay_min)
    `WF_TB_KNOB(fab_delay_max)
    `WF_TB_KNOB(fab_reorder)
    `WF_TB_KNOB(fab_idle_pct)
    `WF_TB_KNOB(fab_snp_depth)
    `WF_TB_KNOB(fab_rsp_depth)
    `WF_TB_KNOB(fab_dat_depth)
    `WF_TB_KNOB(fab_crd_start)
    `WF_TB_KNOB(fab_crd_ret_max)
    `WF_TB_KNOB(fab_retry_ready_pct)
    `WF_TB_KNOB(fab_hold_chan)
    `WF_TB_KNOB(fab_hold_start)
    `WF_TB_KNOB(fab_hold_len)
    `WF_TB_KNOB(fab_req_delay_min)
    `WF_TB_KNOB(fab_req_delay_max)
    `WF_TB_KNOB(fab_retry_delay_min)
    `WF_TB_KNOB(fab_retry_delay_max)
    `WF_TB_KNOB(fab_resend_max)
    `WF_TB_KNOB(fab_req_order)
    `WF_TB_KNOB(axi_lat_min)
    `WF_TB_KNOB(axi_lat_max)
    `WF_TB_KNOB(axi_fixed_lat)
    `WF_TB_KNOB(axi_arready_pct)
    `WF_TB_KNOB(axi_awready_pct)
    `WF_TB_KNOB(axi_wready_pct)
    `WF_TB_KNOB(axi_rvalid_pct)
    `WF_TB_KNOB(axi_bvalid_pct)
    `WF_TB_KNOB(axi_rerr_pct)
    `WF_TB_KNOB(axi_berr_pct)
    `WF_TB_KNOB(mem_init)
    `WF_TB_KNOB(rnd_reqs)
    `WF_TB_KNOB(rnd_lines)
    `WF_TB_KNOB(rnd_ru_pct)
    `WF_TB_KNOB(rnd_store_pct)
    `WF_TB_KNOB(rnd_max_out)
    `WF_TB_KNOB(rnd_gap_max)
    `WF_TB_KNOB(rnd_evict_pct)
    `WF_TB_KNOB(rnd_agents)
    `WF_TB_KNOB(rnd_fresh)
    `WF_TB_KNOB(rnd_upgrade_pct)
    `WF_TB_KNOB(rnd_atomic_pct)
    `WF_TB_KNOB(rnd_io_reqs)
    `WF_TB_KNOB(rnd_sets)
    `WF_TB_KNOB(rnd_capacity)
    `WF_TB_KNOB(rnd_reuse_pct)
    `WF_TB_KNOB(fab_snp_resp_delay)
    `WF_TB_KNOB(rnd_md_sets)
    `WF_TB_KNOB(compack_home_txn)
  endfunction

  `undef WF_TB_KNOB

  // Reset of the slice and of every model around it
  task automatic apply_reset(int cycles, bit enable_md = 1);
    rst_n <= 1'b0;
    // the models sample this edge before reset, so the shared state goes one edge later
    @(posedge clk);
    reset_shared_state();
    repeat (cycles) @(posedge clk);
    // again, after the models have dropped their state and memory has settled
    reset_shared_state();
    tb_last_progress = tb_cycle;
    // Release between edges so a model can drive a port in the first cycle
    @(negedge clk);
    rst_n = 1'b1;
    // MD hands out REQ credits only once software enables it; memory metadata starts at zero
    if (TB_VARIANT == VAR_MD && enable_md) begin
      bit err;
      repeat (2) @(posedge clk);
      u_apb.apb_write(12'h004, 32'h1, err);
      if (err) tb_error("apb: PSLVERR on the write of CONTROL.MD_ENABLE");
    end
  endtask

  // End of test
  bit finished = 0;

  function automatic void tb_finish(string reason);
    if (finished) return;
    finished = 1;
    if (reason == "" && tb_error_count != 0)
      reason = $sformatf("%0d errors, first: %s", tb_error_count, tb_first_error);
    if (reason == "" && tb_check_count == 0) reason = "no checks made";
    $display("checks %0d errors %0d cycles %0d completions %0d", tb_check_count, tb_error_count,
             tb_cycle, tb_completions);
    if (reason == "") $display("RESULT %s PASS", test_name);
    else $display("RESULT %s FAIL %s", test_name, reason);
    $finish;
  endfunction

  function automatic int issued_outstanding();
    int n;
    n = 0;
    for (int a = 0; a < NUM_AGENTS; a++) n += agent_outstanding[a];
    return n;
  endfunction

  // Watchdog and cycle budget
  always @(posedge clk) begin
    if (rst_n && issued_outstanding() == 0) tb_last_progress = tb_cycle;
    if (rst_n && tb_cycle - tb_last_progress > knob_watchdog)
      tb_finish($sformatf(
                "watchdog: no request completed for %0d cycles, %0d outstanding",
                knob_watchdog,
                issued_outstanding()
                ));
    if (tb_cycle > knob_max_cycles)
      tb_finish($sformatf("cycle budget of %0d exceeded", knob_max_cycles));
  end

  // Memory holds the last written value of every line no agent holds dirty
  task automatic check_memory();
    bit dirty;
    int lines;
    lines = 0;
    foreach (golden_mem[l]) begin
      dirty = 0;
      for (int a = 0; a < NUM_CACHE_AGENTS; a++) if (state_of(a, l) == GS_M) dirty = 1;
      if (dirty) continue;
      lines++;
      tb_check(mem_read(l) == golden_mem[l], $sformatf(
               "memory: line %h holds %h, last written %h", l, mem_read(l), golden_mem[l]));
    end
  endtask

  task automatic wait_axi_quiet();
    int quiet;
    quiet = 0;
    while (quiet < 200) begin
      @(posedge clk);
      if (home_axi_arvalid || home_axi_awvalid || home_axi_wvalid || u_mem.reads.size() != 0 ||
          u_mem.aws.size() != 0 || u_mem.bs.size() != 0 || u_mem.b_busy || u_mem.r_busy)
        quiet = 0;
      else quiet++;
    end
  endtask

  initial begin
    string reason;
    // a falling edge at the start, so asynchronous resets act before the first clock edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    final_check = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    read_knobs();
    void'($urandom(knob_seed));
    if (!u_tests.configure(test_name) && !u_admit.configure(test_name) &&
        !u_md_install.configure(u_tests.base_name(test_name))) begin
      tb_finish($sformatf("unknown test %s", test_name));
    end
    // plusargs override the test's own settings
    read_knobs();
    slice_id = slice_id_t'(knob_slice);
    tb_variant_md = int'(TB_VARIANT == VAR_MD);
    apply_reset(10);
    reason = "";
    u_tests.wait_ready(reason);
    if (reason == "") begin
      tb_test_name = u_tests.base_name(test_name);
      tb_test_started = 1;
      @(posedge clk);
      if (tb_test_owners != 1)
        reason = $sformatf("%0d test modules own %s", tb_test_owners, tb_test_name);
      else wait (tb_test_ended);
    end
    if (reason == "") reason = tb_test_reason;
    if (reason == "") u_tests.wait_idle();
    if (reason == "") begin
      wait_axi_quiet();
      check_memory();
    end

    // A failed test skips the drain, so credits of its last messages are still on their way
    if (reason != "") repeat (8) @(posedge clk);
    @(posedge clk);
    final_check <= 1'b1;
    @(posedge clk);
    final_check <= 1'b0;
    repeat (4) @(posedge clk);
    tb_finish(reason);
  end

  final begin
    if (!finished)
      $display("RESULT %s FAIL simulation stopped before the end of the test", test_name);
  end

  // I/O write completions in the order the slice sends them
  always @(posedge clk) begin
    if (home_fab_rsp_valid && home_fab_rsp.opcode == RSP_COMP) begin
      if (home_fab_rsp.tgt == agent_id_t'(IO_AGENT_BASE)) g_io[0].u_agent.comp_at_port(home_fab_rsp.txn);
      if (home_fab_rsp.tgt == agent_id_t'(IO_AGENT_BASE + 1)) g_io[1].u_agent.comp_at_port(home_fab_rsp.txn);
    end
  end

endmodule
