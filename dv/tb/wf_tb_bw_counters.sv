// Cycle counters of the slice's read and write paths, counted while a test sets `counting`
module wf_tb_bw_counters
  import wf_pkg::*;
  import wf_mem_pkg::*;
  import wf_tb_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  bit counting;
  longint cycles;

  // Fabric ports
  longint req_offered[NUM_CLS];
  longint req_accepted[NUM_CLS];
  longint retry_acks[NUM_RETRY_CLS];
  longint credit_grants[NUM_RETRY_CLS];
  longint req_credit_empty[NUM_CLS];
  longint rsp_in_beats;
  longint dat_in_beats;
  longint dat_in_credit_empty;
  longint dat_out_beats;
  longint dat_out_credit_stall;
  longint rsp_out_msgs;
  longint grants_unsent_sum;
  int grants_unsent_max;
  longint grants_queued_sum;
  int grants_queued_max;

  // Tracker
  longint pool_used_sum[NUM_POOLS];
  int pool_used_max[NUM_POOLS];
  longint entries_read_sum;
  longint entries_victim_sum;
  int entries_max;
  longint lookups;
  longint lookup_stalls;
  longint dir_passes;
  longint releases;

  // Memory interface
  longint read_slots_sum;
  int read_slots_max;
  longint read_slots_full;
  longint mem_rd_stalls;
  longint mem_wr_stalls;
  longint reads_behind_write_sum;
  int reads_behind_write_max;
  longint reads_queued_ar_sum;
  longint wq_used_sum;
  int wq_used_max;
  longint pending_writes_sum;
  int pending_writes_max;
  longint md_writebacks_sum;
  int md_writebacks_max;
  longint writes_behind_write_sum;
  int writes_behind_write_max;

  // Data buffer ports: R and merge writes, inbound DAT writes, outbound DAT reads, W reads
  longint buf_mem_wr_stalls;
  longint buf_ing_wr_stalls;
  longint buf_egr_rd_stalls;
  longint buf_mem_rd_stalls;

  // AXI
  longint ar_fires;
  longint r_beats;
  longint aw_fires;
  longint w_beats;
  longint b_fires;

  function automatic void clear();
    cycles = 0;
    foreach (req_offered[c]) begin
      req_offered[c] = 0;
      req_accepted[c] = 0;
      req_credit_empty[c] = 0;
    end
    foreach (retry_acks[c]) begin
      retry_acks[c] = 0;
      credit_grants[c] = 0;
    end
    rsp_in_beats = 0;
    dat_in_beats = 0;
    dat_in_credit_empty = 0;
    dat_out_beats = 0;
    dat_out_credit_stall = 0;
    rsp_out_msgs = 0;
    grants_unsent_sum = 0;
    grants_unsent_max = 0;
    grants_queued_sum = 0;
    grants_queued_max = 0;
    foreach (pool_used_sum[p]) begin
      pool_used_sum[p] = 0;
      pool_used_max[p] = 0;
    end
    entries_read_sum = 0;
    entries_victim_sum = 0;
    entries_max = 0;
    lookups = 0;
    lookup_stalls = 0;
    dir_passes = 0;
    releases = 0;
    read_slots_sum = 0;
    read_slots_max = 0;
    read_slots_full = 0;
    mem_rd_stalls = 0;
    mem_wr_stalls = 0;
    reads_behind_write_sum = 0;
    reads_behind_write_max = 0;
    reads_queued_ar_sum = 0;
    wq_used_sum = 0;
    wq_used_max = 0;
    pending_writes_sum = 0;
    pending_writes_max = 0;
    md_writebacks_sum = 0;
    md_writebacks_max = 0;
    writes_behind_write_sum = 0;
    writes_behind_write_max = 0;
    buf_mem_wr_stalls = 0;
    buf_ing_wr_stalls = 0;
    buf_egr_rd_stalls = 0;
    buf_mem_rd_stalls = 0;
    ar_fires = 0;
    r_beats = 0;
    aw_fires = 0;
    w_beats = 0;
    b_fires = 0;
  endfunction

  initial begin
    counting = 0;
    clear();
  end

  // Outbound DAT credits the home holds, seen at the port, so that the count also works with a
  // unit replaced by its netlist
  int home_dat_credits;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) home_dat_credits <= 0;
    else
      home_dat_credits <= home_dat_credits + int'(tb_top.fab_home_dat_crd) -
          int'(tb_top.home_fab_dat_valid);
  end

  // Grants whose entry is claimed: given but not yet resent, and resent but not yet accepted
  int grants_unsent;
  int grants_queued;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grants_unsent <= 0;
      grants_queued <= 0;
    end else begin
      grants_unsent <= grants_unsent +
          int'(tb_top.home_fab_retry_valid && tb_top.fab_home_retry_ready &&
               tb_top.home_fab_retry.opcode == RTY_CREDIT_GRANT) -
          int'(tb_top.fab_home_req_valid && tb_top.fab_home_req.granted);
      grants_queued <= grants_queued +
          int'(tb_top.fab_home_req_valid && tb_top.fab_home_req.granted) -
          int'(tb_top.u_dut.ing_trk_req_valid && tb_top.u_dut.ing_trk_req.msg.granted);
    end
  end

  // Tracker entries whose provisional D3 result awaits its read's metadata. A later result of
  // such an entry is its replay and no new lookup, so first_result() leaves it out.
  bit prov_open[TRK_ENTRIES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (prov_open[i]) prov_open[i] <= 0;
    end else begin
      if (tb_top.u_dut.dir_confirm_valid) prov_open[tb_top.u_dut.dir_confirm_id] <= 0;
      if (tb_top.u_dut.dir_res_valid) prov_open[tb_top.u_dut.dir_res.trk_id] <= tb_top.u_dut.dir_res_prov;
    end
  end

  // A D3 result in this cycle that is the first of its request
  function automatic bit first_result();
    return tb_top.u_dut.dir_res_valid && !prov_open[tb_top.u_dut.dir_res.trk_id];
  endfunction

  function automatic void note_max(inout int max_seen, input int value);
    if (value > max_seen) max_seen = value;
  endfunction

  always @(posedge clk) begin
    if (rst_n && counting) begin
      int reads;
      int victims;
      int behind;
      int queued;
      int busy;
      int waiting;
      cycles++;

      // fabric
      for (int c = 0; c < NUM_CLS; c++) begin
        if (tb_top.fab_home_req_valid && class_of(tb_top.fab_home_req.opcode) == req_class_e'(c))
          req_offered[c]++;
        if (tb_top.u_dut.ing_trk_req_valid && tb_top.u_dut.ing_trk_req.cls == req_class_e'(c))
          req_accepted[c]++;
        if (tb_top.u_fabric.req_crd[c] == 0) req_credit_empty[c]++;
      end
      if (tb_top.home_fab_retry_valid && tb_top.fab_home_retry_ready) begin
        if (tb_top.home_fab_retry.opcode == RTY_RETRY_ACK)
          retry_acks[int'(tb_top.home_fab_retry.cls)]++;
        else credit_grants[int'(tb_top.home_fab_retry.cls)]++;
      end
      if (tb_top.fab_home_rsp_valid) rsp_in_beats++;
      if (tb_top.fab_home_dat_valid) dat_in_beats++;
      if (tb_top.u_fabric.dat_crd == 0) dat_in_credit_empty++;
      if (tb_top.home_fab_dat_valid) dat_out_beats++;
      if (home_dat_credits == 0 && tb_top.u_dut.trk_egr_dat_valid)
        dat_out_credit_stall++;
      if (tb_top.home_fab_rsp_valid) rsp_out_msgs++;
      grants_unsent_sum += grants_unsent;
      note_max(grants_unsent_max, grants_unsent);
      grants_queued_sum += grants_queued;
      note_max(grants_queued_max, grants_queued);

      // tracker
      for (int p = 0; p < NUM_POOLS; p++) begin
        pool_used_sum[p] += longint'(tb_top.u_dut.u_tracker.u_pool.used[p]);
        note_max(pool_used_max[p], int'(tb_top.u_dut.u_tracker.u_pool.used[p]));
      end
      reads = 0;
      victims = 0;
      for (int i = 0; i < TRK_ENTRIES; i++) begin
        if (!tb_top.u_dut.u_tracker.ent_valid[i]) continue;
        if (tb_top.u_dut.u_tracker.ent_opcode[i] inside {REQ_VICTIM_CLEAN, REQ_VICTIM_DIRTY})
          victims++;
        else reads++;
      end
      entries_read_sum += reads;
      entries_victim_sum += victims;
      note_max(entries_max, reads + victims);
      if (tb_top.u_dut.trk_dir_req_valid) begin
        if (tb_top.u_dut.dir_trk_req_ready) lookups++;
        else lookup_stalls++;
      end
      if (tb_top.u_dut.dir_perf[PERF_DIR_PASS]) dir_passes++;
      if (tb_top.u_dut.u_tracker.rel_valid) releases++;

      // memory interface
      if (tb_top.u_dut.trk_mem_rd_valid && !tb_top.u_dut.mem_trk_rd_ready) mem_rd_stalls++;
      if (tb_top.u_dut.trk_mem_wr_valid && !tb_top.u_dut.mem_trk_wr_ready) mem_wr_stalls++;
      behind = 0;
      queued = 0;
      busy = 0;
      for (int s = 0; s < READ_SLOTS; s++) begin
        if (tb_top.u_dut.u_mem_if.u_rd.state_q[s] != RS_FREE) busy++;
        if (tb_top.u_dut.u_mem_if.u_rd.state_q[s] inside {RS_WAIT, RS_RECHECK, RS_LOOKUP})
          behind++;
        if (tb_top.u_dut.u_mem_if.u_rd.state_q[s] == RS_ARQ) queued++;
      end
      read_slots_sum += busy;
      note_max(read_slots_max, busy);
      if (busy == READ_SLOTS) read_slots_full++;
      reads_behind_write_sum += behind;
      note_max(reads_behind_write_max, behind);
      reads_queued_ar_sum += queued;
      wq_used_sum += longint'(tb_top.u_dut.u_mem_if.u_pwt.wq_cnt_q);
      note_max(wq_used_max, int'(tb_top.u_dut.u_mem_if.u_pwt.wq_cnt_q));
      pending_writes_sum += longint'(tb_top.u_dut.u_mem_if.u_pwt.pend_cnt_q);
      note_max(pending_writes_max, int'(tb_top.u_dut.u_mem_if.u_pwt.pend_cnt_q));
      md_writebacks_sum += longint'(tb_top.u_dut.u_mem_if.u_pwt.md_cnt_q);
      note_max(md_writebacks_max, int'(tb_top.u_dut.u_mem_if.u_pwt.md_cnt_q));
      waiting = 0;
      for (int e = 0; e < PWT_ENTRIES; e++)
        if (tb_top.u_dut.u_mem_if.u_pwt.state_q[e] == PWT_QUEUED &&
            tb_top.u_dut.u_mem_if.u_pwt.pred_pending_q[e])
          waiting++;
      writes_behind_write_sum += waiting;
      note_max(writes_behind_write_max, waiting);

      // data buffer
      if (tb_top.u_dut.mem_buf_wr_valid && !tb_top.u_dut.buf_mem_wr_ready) buf_mem_wr_stalls++;
      if (tb_top.u_dut.ing_buf_wr_valid && !tb_top.u_dut.buf_ing_wr_ready) buf_ing_wr_stalls++;
      if (tb_top.u_dut.egr_buf_rd_valid && !tb_top.u_dut.buf_egr_rd_ready) buf_egr_rd_stalls++;
      if (tb_top.u_dut.mem_buf_rd_valid && !tb_top.u_dut.buf_mem_rd_ready) buf_mem_rd_stalls++;

      // AXI
      if (tb_top.home_axi_arvalid && tb_top.axi_home_arready) ar_fires++;
      if (tb_top.axi_home_rvalid && tb_top.home_axi_rready) r_beats++;
      if (tb_top.home_axi_awvalid && tb_top.axi_home_awready) aw_fires++;
      if (tb_top.home_axi_wvalid && tb_top.axi_home_wready) w_beats++;
      if (tb_top.axi_home_bvalid && tb_top.home_axi_bready) b_fires++;
    end
  end

  function automatic string per_cycle(longint count);
    return $sformatf("%0d (%0.3f per cycle)", count, real'(count) / real'(cycles));
  endfunction

  function automatic string mean_max(longint sum, int max_seen);
    return $sformatf("mean %0.1f, max %0d", real'(sum) / real'(cycles), max_seen);
  endfunction

  function automatic void line(string test, string counter, string value);
    $display("MEASURE %s %s %s", test, counter, value);
  endfunction

  function automatic string class_name(int c);
    case (req_class_e'(c))
      CLS_VICTIM: return "victim";
      CLS_COH: return "coh";
      CLS_IO: return "io";
      default: return "io_read";
    endcase
  endfunction

  function automatic void report(string test);
    line(test, "cycles", $sformatf("%0d", cycles));
    for (int c = 0; c < NUM_CLS; c++) begin
      line(test, {"req_offered_", class_name(c)}, per_cycle(req_offered[c]));
      line(test, {"req_accepted_", class_name(c)}, per_cycle(req_accepted[c]));
      line(test, {"req_credit_empty_", class_name(c)}, per_cycle(req_credit_empty[c]));
    end
    for (int c = 0; c < NUM_RETRY_CLS; c++) begin
      line(test, {"retry_ack_", class_name(c)}, per_cycle(retry_acks[c]));
      line(test, {"credit_grant_", class_name(c)}, per_cycle(credit_grants[c]));
    end
    line(test, "rsp_in", per_cycle(rsp_in_beats));
    line(test, "dat_in_beats", per_cycle(dat_in_beats));
    line(test, "dat_in_credit_empty", per_cycle(dat_in_credit_empty));
    line(test, "dat_out_beats", per_cycle(dat_out_beats));
    line(test, "dat_out_credit_stall", per_cycle(dat_out_credit_stall));
    line(test, "rsp_out", per_cycle(rsp_out_msgs));
    line(test, "grants_not_resent", mean_max(grants_unsent_sum, grants_unsent_max));
    line(test, "grants_resent_not_accepted", mean_max(grants_queued_sum, grants_queued_max));
    for (int p = 0; p < NUM_POOLS; p++) begin
      pool_e pool;
      pool = pool_e'(p);
      line(test, {"tracker_pool_", pool.name()}, mean_max(pool_used_sum[p], pool_used_max[p]));
    end
    line(test, "tracker_entries_reads", $sformatf("mean %0.1f", real'(entries_read_sum) / real'(cycles)));
    line(test, "tracker_entries_victims", $sformatf("mean %0.1f", real'(entries_victim_sum) / real'(cycles)));
    line(test, "tracker_entries_max", $sformatf("%0d", entries_max));
    line(test, "tracker_releases", per_cycle(releases));
    line(test, "lookups", per_cycle(lookups));
    line(test, "lookup_stalls", per_cycle(lookup_stalls));
    line(test, "dir_passes", per_cycle(dir_passes));
    line(test, "read_slots_busy", mean_max(read_slots_sum, read_slots_max));
    line(test, "read_slots_all_busy", per_cycle(read_slots_full));
    line(test, "mem_rd_req_stalls", per_cycle(mem_rd_stalls));
    line(test, "mem_wr_req_stalls", per_cycle(mem_wr_stalls));
    line(test, "reads_behind_write", mean_max(reads_behind_write_sum, reads_behind_write_max));
    line(test, "reads_queued_ar", $sformatf("mean %0.1f", real'(reads_queued_ar_sum) / real'(cycles)));
    line(test, "write_queue", mean_max(wq_used_sum, wq_used_max));
    line(test, "pending_writes", mean_max(pending_writes_sum, pending_writes_max));
    line(test, "md_writebacks_pending", mean_max(md_writebacks_sum, md_writebacks_max));
    line(test, "writes_behind_write", mean_max(writes_behind_write_sum, writes_behind_write_max));
    line(test, "buf_conflict_r_write", per_cycle(buf_mem_wr_stalls));
    line(test, "buf_conflict_dat_in_write", per_cycle(buf_ing_wr_stalls));
    line(test, "buf_conflict_dat_out_read", per_cycle(buf_egr_rd_stalls));
    line(test, "buf_conflict_w_read", per_cycle(buf_mem_rd_stalls));
    line(test, "axi_ar", per_cycle(ar_fires));
    line(test, "axi_r_beats", per_cycle(r_beats));
    line(test, "axi_aw", per_cycle(aw_fires));
    line(test, "axi_w_beats", per_cycle(w_beats));
    line(test, "axi_b", per_cycle(b_fires));
  endfunction

endmodule
