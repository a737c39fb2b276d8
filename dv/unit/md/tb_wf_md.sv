// MD directory pipeline and memory interface against a reference directory and an AXI memory
module tb_wf_md;
  import wf_pkg::*;

  localparam int unsigned InitCycles = 64;

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------

  logic                            clk;
  logic                            rst_n;

  logic                            trk_dir_req_valid;
  dir_lookup_t                     trk_dir_req;
  logic                            dir_trk_req_ready;
  logic                            trk_dir_cmpl_valid;
  trk_id_t                         trk_dir_cmpl_id;
  logic                            dir_stall;
  logic                            dir_res_valid;
  dir_result_t                     dir_res;
  logic                            dir_res_prov;
  logic                            dir_confirm_valid;
  trk_id_t                         dir_confirm_id;
  logic                            dir_ing_init_done;
  logic                            mem_dir_meta_valid;
  mem_meta_t                       mem_dir_meta;
  logic                            dir_mem_rd_valid;
  mem_rd_req_t                     dir_mem_rd;
  logic                            mem_dir_rd_ready;
  logic                            dir_trk_rd_valid;
  trk_id_t                         dir_trk_rd_id;
  logic                            trk_dir_rd_taken;
  trk_vec_t                        trk_dir_kill_hit;
  logic                            wb_mem_wr_valid;
  mem_wr_req_t                     wb_mem_wr;
  md_wb_idx_t                      wb_mem_wr_idx;
  logic                            mem_wb_wr_ready;
  logic                            mem_wb_done_valid;
  md_wb_done_t                     mem_wb_done;
  logic                            mem_wb_merged_valid;
  md_wb_idx_t                      mem_wb_merged_idx;
  logic                            wb_trk_kill_valid;
  line_addr_t                      wb_trk_kill_line;
  cfg_t                            cfg;
  err_evt_t                        dir_ras_err;
  err_evt_t                        dir_wb_ras_err;
  err_evt_t                        dir_overflow_ras_err;
  err_evt_t                        dir_park_ras_err;
  err_evt_t                        dir_meta_ras_err;
  err_evt_t                        dir_wait_ras_err;
  logic                            dir_trk_reissue_valid;
  trk_id_t                         dir_trk_reissue_id;
  perf_vec_t                       dir_perf;

  logic                            trk_mem_rd_valid;
  mem_rd_req_t                     trk_mem_rd;
  logic                            mem_trk_rd_ready;
  logic                            trk_mem_drop_valid;
  trk_id_t                         trk_mem_drop_id;
  logic                            mem_trk_rdata_valid;
  mem_trk_evt_t                    mem_trk_rdata;
  logic                            mem_trk_rd_done_valid;
  trk_id_t                         mem_trk_rd_done_id;
  logic                            mem_trk_wr_ready;
  logic                            trk_mem_wr_valid;
  mem_wr_req_t                     trk_mem_wr;
  err_evt_t                        mem_ras_err;
  err_evt_t                        mem_wr_ras_err;
  logic                            mem_wb_lost_valid;
  line_addr_t                      mem_wb_lost_line;
  perf_vec_t                       mem_perf;

  logic                            arvalid;
  logic                            arready;
  logic         [    AXI_ID_W-1:0] arid;
  logic         [  AXI_ADDR_W-1:0] araddr;
  logic         [             7:0] arlen;
  logic                            rvalid;
  logic                            rready;
  logic         [    AXI_ID_W-1:0] rid;
  logic         [             1:0] rresp;
  logic                            rlast;
  logic         [ AXI_RUSER_W-1:0] ruser;
  logic                            awvalid;
  logic                            awready;
  logic         [    AXI_ID_W-1:0] awid;
  logic         [  AXI_ADDR_W-1:0] awaddr;
  logic         [             7:0] awlen;
  logic         [AXI_AWUSER_W-1:0] awuser;
  logic                            wvalid;
  logic                            wready;
  logic         [  AXI_STRB_W-1:0] wstrb;
  logic                            wlast;
  logic                            bvalid;
  logic                            bready;
  logic         [    AXI_ID_W-1:0] bid;
  logic         [             1:0] bresp;

  initial clk = 1'b0;
  always #5ns clk = !clk;

  initial cfg = '0;
  initial dir_stall = 1'b0;

  wf_dir_pipe_md u_pipe (
      .clk                  (clk),
      .rst_n                (rst_n),
      .trk_dir_req_valid    (trk_dir_req_valid),
      .trk_dir_req          (trk_dir_req),
      .dir_trk_req_ready    (dir_trk_req_ready),
      .trk_dir_cmpl_valid   (trk_dir_cmpl_valid),
      .trk_dir_cmpl_id      (trk_dir_cmpl_id),
      .snp_dir_stall        (dir_stall),
      .dir_trk_reissue_valid(dir_trk_reissue_valid),
      .dir_trk_reissue_id   (dir_trk_reissue_id),
      .dir_res_valid        (dir_res_valid),
      .dir_res              (dir_res),
      .dir_res_prov         (dir_res_prov),
      .dir_confirm_valid    (dir_confirm_valid),
      .dir_confirm_id       (dir_confirm_id),
      .dir_ing_init_done    (dir_ing_init_done),
      .mem_dir_meta_valid   (mem_dir_meta_valid),
      .mem_dir_meta         (mem_dir_meta),
      .trk_mem_rd_valid     (trk_mem_rd_valid),
      .trk_mem_rd           (trk_mem_rd),
      .mem_trk_rd_ready     (mem_trk_rd_ready),
      .mem_trk_rd_done_valid(mem_trk_rd_done_valid),
      .mem_trk_rd_done_id   (mem_trk_rd_done_id),
      .dir_mem_rd_valid     (dir_mem_rd_valid),
      .dir_mem_rd           (dir_mem_rd),
      .mem_dir_rd_ready     (mem_dir_rd_ready),
      .dir_trk_rd_valid     (dir_trk_rd_valid),
      .dir_trk_rd_id        (dir_trk_rd_id),
      .trk_dir_rd_taken     (trk_dir_rd_taken),
      .trk_dir_kill_hit     (trk_dir_kill_hit),
      .wb_mem_wr_valid      (wb_mem_wr_valid),
      .wb_mem_wr            (wb_mem_wr),
      .wb_mem_wr_idx        (wb_mem_wr_idx),
      .mem_wb_wr_ready      (mem_wb_wr_ready),
      .mem_wb_done_valid    (mem_wb_done_valid),
      .mem_wb_done          (mem_wb_done),
      .mem_wb_merged_valid  (mem_wb_merged_valid),
      .mem_wb_merged_idx    (mem_wb_merged_idx),
      .mem_wb_lost_valid    (mem_wb_lost_valid),
      .mem_wb_lost_line     (mem_wb_lost_line),
      .wb_trk_kill_valid    (wb_trk_kill_valid),
      .wb_trk_kill_line     (wb_trk_kill_line),
      .cfg                  (cfg),
      .dir_ras_err          (dir_ras_err),
      .dir_park_ras_err     (dir_park_ras_err),
      .dir_wb_ras_err       (dir_wb_ras_err),
      .dir_overflow_ras_err (dir_overflow_ras_err),
      .dir_meta_ras_err     (dir_meta_ras_err),
      .dir_wait_ras_err     (dir_wait_ras_err),
      .dir_perf             (dir_perf)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  wf_mem_if #(
      .VARIANT(VAR_MD)
  ) u_mem (
      .clk                  (clk),
      .rst_n                (rst_n),
      .trk_mem_rd_valid     (trk_mem_rd_valid),
      .trk_mem_rd           (trk_mem_rd),
      .mem_trk_rd_ready     (mem_trk_rd_ready),
      .trk_mem_drop_valid   (trk_mem_drop_valid),
      .trk_mem_drop_id      (trk_mem_drop_id),
      .trk_mem_wr_valid     (trk_mem_wr_valid),
      .trk_mem_wr           (trk_mem_wr),
      .mem_trk_wr_ready     (mem_trk_wr_ready),
      .mem_trk_rdata_valid  (mem_trk_rdata_valid),
      .mem_trk_rdata        (mem_trk_rdata),
      .mem_trk_rd_done_valid(mem_trk_rd_done_valid),
      .mem_trk_rd_done_id   (mem_trk_rd_done_id),
      .mem_trk_wr_held_valid(),
      .mem_trk_wr_held_id   (),
      .mem_trk_wr_free_valid(),
      .mem_trk_wr_free_id   (),
      .mem_dir_meta_valid   (mem_dir_meta_valid),
      .mem_dir_meta         (mem_dir_meta),
      .dir_mem_rd_valid     (dir_mem_rd_valid),
      .dir_mem_rd           (dir_mem_rd),
      .mem_dir_rd_ready     (mem_dir_rd_ready),
      .dir_res_valid        (dir_res_valid),
      .dir_res              (dir_res),
      .wb_mem_wr_valid      (wb_mem_wr_valid),
      .wb_mem_wr            (wb_mem_wr),
      .wb_mem_wr_idx        (wb_mem_wr_idx),
      .mem_wb_wr_ready      (mem_wb_wr_ready),
      .mem_wb_done_valid    (mem_wb_done_valid),
      .mem_wb_done          (mem_wb_done),
      .mem_wb_merged_valid  (mem_wb_merged_valid),
      .mem_wb_merged_idx    (mem_wb_merged_idx),
      .mem_wb_lost_valid    (mem_wb_lost_valid),
      .mem_wb_lost_line     (mem_wb_lost_line),
      .evc_mem_hold_valid   (1'b0),
      .evc_mem_hold_line    ('0),
      .evc_mem_cancel_valid (1'b0),
      .evc_mem_cancel_line  ('0),
      .mem_buf_wr_valid     (),
      .mem_buf_wr           (),
      .buf_mem_wr_ready     (1'b1),
      .mem_buf_rd_valid     (),
      .mem_buf_rd           (),
      .buf_mem_rd_ready     (1'b1),
      .buf_mem_rdata        ('0),
      .home_axi_arvalid     (arvalid),
      .axi_home_arready     (arready),
      .home_axi_arid        (arid),
      .home_axi_araddr      (araddr),
      .home_axi_arlen       (arlen),
      .home_axi_arsize      (),
      .home_axi_arburst     (),
      .home_axi_arcache     (),
      .home_axi_arprot      (),
      .axi_home_rvalid      (rvalid),
      .home_axi_rready      (rready),
      .axi_home_rid         (rid),
      .axi_home_rdata       ('0),
      .axi_home_rresp       (rresp),
      .axi_home_rlast       (rlast),
      .axi_home_ruser       (ruser),
      .home_axi_awvalid     (awvalid),
      .axi_home_awready     (awready),
      .home_axi_awid        (awid),
      .home_axi_awaddr      (awaddr),
      .home_axi_awlen       (awlen),
      .home_axi_awsize      (),
      .home_axi_awburst     (),
      .home_axi_awcache     (),
      .home_axi_awprot      (),
      .home_axi_awuser      (awuser),
      .home_axi_wvalid      (wvalid),
      .axi_home_wready      (wready),
      .home_axi_wdata       (),
      .home_axi_wstrb       (wstrb),
      .home_axi_wlast       (wlast),
      .home_axi_wuser       (),
      .axi_home_bvalid      (bvalid),
      .home_axi_bready      (bready),
      .axi_home_bid         (bid),
      .axi_home_bresp       (bresp),
      .mem_ras_err          (mem_ras_err),
      .mem_wr_ras_err       (mem_wr_ras_err),
      .mem_perf             (mem_perf)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------------

  int unsigned passed = 0;
  int unsigned failed = 0;
  longint unsigned cycle = 0;

  function automatic void check(bit cond, string what);
    if (cond) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL @%0d: %s", cycle, what);
    end
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------------------------
  // Metadata code, as the interface specification gives it: data bit j sits at the j-th codeword
  // position from 3 up that is not a power of two, check bit i is the parity of the data bits
  // whose position has bit i set, and bit 23 makes the parity of the whole word even
  // ---------------------------------------------------------------------------------------------

  function automatic logic [23:0] meta_code(dir_state_e state, agent_vec_t vec);
    logic [17:0] data;
    logic [4:0] check_bits;
    int unsigned pos;
    int unsigned j;
    data = {state, vec};
    check_bits = '0;
    pos = 3;
    j = 0;
    while (j < 18) begin
      if ((pos & (pos - 1)) != 0) begin
        for (int i = 0; i < 5; i++) begin
          if (pos[i]) check_bits[i] ^= data[j];
        end
        j++;
      end
      pos++;
    end
    return {^{data, check_bits}, check_bits, data};
  endfunction

  // ---------------------------------------------------------------------------------------------
  // AXI memory: metadata per line, fixed latency, error responses on request
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_addr_t          line;
    int unsigned         beats;
    longint unsigned     due;
  } rd_job_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_addr_t          line;
    int unsigned         len;
    logic [23:0]         meta;
  } aw_job_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
    longint unsigned     due;
  } b_job_t;

  logic [23:0] mem_meta[line_addr_t];
  int unsigned ar_count[line_addr_t];
  int unsigned ar_meta_count[line_addr_t];
  int unsigned aw_meta_count[line_addr_t];
  int unsigned rresp_err_left[line_addr_t];
  logic [23:0] rresp_err_ruser[line_addr_t];
  int unsigned bresp_err_left[line_addr_t];
  int unsigned read_latency = 20;
  int unsigned write_latency = 20;
  int unsigned ar_total = 0;
  int unsigned wb_meta_mismatch = 0;

  rd_job_t rd_jobs[$];
  aw_job_t aw_jobs[$];
  b_job_t b_jobs[$];
  int unsigned r_beat = 0;
  int unsigned w_beats = 0;

  function automatic logic [23:0] mem_meta_of(line_addr_t line);
    return mem_meta.exists(line) ? mem_meta[line] : '0;
  endfunction

  assign arready = 1'b1;
  assign awready = 1'b1;
  assign wready  = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
      bvalid <= 1'b0;
      r_beat  = 0;
      w_beats = 0;
      rd_jobs.delete();
      aw_jobs.delete();
      b_jobs.delete();
    end else begin
      // Requests
      if (arvalid && arready) begin
        line_addr_t line;
        line = araddr[AXI_ADDR_W-1:LINE_OFS_W];
        rd_jobs.push_back('{id: arid, line: line, beats: arlen + 1, due: cycle + read_latency});
        ar_total++;
        if (arlen == 0)
          ar_meta_count[line] = ar_meta_count.exists(line) ? ar_meta_count[line] + 1 : 1;
        else ar_count[line] = ar_count.exists(line) ? ar_count[line] + 1 : 1;
      end
      if (awvalid && awready) begin
        aw_jobs.push_back('{id: awid, line: awaddr[AXI_ADDR_W-1:LINE_OFS_W], len: awlen,
                          meta: awuser});
      end
      if (wvalid && wready) begin
        aw_job_t job;
        logic [1:0] resp;
        job = aw_jobs[0];
        w_beats++;
        if (wlast) begin
          check(w_beats == job.len + 1, "W beats match AWLEN");
          if (job.len == 0) begin
            check(wstrb == '0, "metadata-only write has zero strobes");
            aw_meta_count[job.line] = aw_meta_count.exists(job.line) ? aw_meta_count[job.line] + 1 :
                1;
          end
          resp = AXI_RESP_OKAY;
          if (bresp_err_left.exists(job.line) && bresp_err_left[job.line] > 0) begin
            bresp_err_left[job.line]--;
            resp = AXI_RESP_SLVERR;
          end else begin
            mem_meta[job.line] = job.meta;
          end
          b_jobs.push_back('{id: job.id, resp: resp, due: cycle + write_latency});
          void'(aw_jobs.pop_front());
          w_beats = 0;
        end
      end

      // R: the oldest due read, beat by beat
      if (rvalid && rready) begin
        r_beat++;
        if (rlast) begin
          if (rresp != AXI_RESP_OKAY) rresp_err_left[rd_jobs[0].line]--;
          void'(rd_jobs.pop_front());
          r_beat = 0;
        end
      end
      if ((rd_jobs.size() > 0) && (rd_jobs[0].due <= cycle)) begin
        line_addr_t line;
        logic err;
        line = rd_jobs[0].line;
        err  = rresp_err_left.exists(line) && (rresp_err_left[line] > 0);
        rvalid <= 1'b1;
        rid    <= rd_jobs[0].id;
        rresp  <= err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        rlast  <= (r_beat + 1 == rd_jobs[0].beats);
        ruser  <= {1'b0, (err && rresp_err_ruser.exists(line)) ? rresp_err_ruser[line] :
            mem_meta_of(line)};
      end else begin
        rvalid <= 1'b0;
      end

      // B
      if (bvalid && bready) void'(b_jobs.pop_front());
      if ((b_jobs.size() > 0) && (b_jobs[0].due <= cycle)) begin
        bvalid <= 1'b1;
        bid    <= b_jobs[0].id;
        bresp  <= b_jobs[0].resp;
      end else begin
        bvalid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Reference directory and decision, from the protocol's ReadShared and ReadUnique table
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    dir_state_e state;
    agent_vec_t vec;
  } ref_t;

  typedef struct {
    dir_state_e next_state;
    agent_vec_t next_vec;
    logic       fwd;
    agent_id_t  fwd_tgt;
    agent_vec_t inv_vec;
    logic       unknown;
  } expect_t;

  ref_t ref_dir[line_addr_t];
  bit expect_unknown[line_addr_t];
  // Lines whose next commit may go either way, because it races with the line's entry into the
  // holders-unknown table
  bit unknown_either[line_addr_t];

  function automatic ref_t ref_of(line_addr_t line);
    return ref_dir.exists(line) ? ref_dir[line] : '{state: DIR_I, vec: '0};
  endfunction

  function automatic expect_t ref_decide(req_opcode_e op, agent_id_t agent, ref_t prev,
                                         bit unknown);
    expect_t e;
    agent_vec_t me;
    me = agent_vec_t'(1) << agent;
    e  = '{next_state: DIR_E, next_vec: me, fwd: 0, fwd_tgt: '0, inv_vec: '0, unknown: unknown};
    // A Victim removes a listed agent, and the line leaves in I with its last holder. Holders
    // unknown, it is decided as from I and is stale.
    if (op inside {REQ_VICTIM_CLEAN, REQ_VICTIM_DIRTY}) begin
      e.next_state = unknown ? DIR_I : prev.state;
      e.next_vec   = unknown ? '0 : prev.vec & ~me;
      if (e.next_vec == '0) e.next_state = DIR_I;
      return e;
    end
    // I/O reads and Upgrades with unknown holders leave the line in I
    if (unknown && (op inside {REQ_IO_READ, REQ_UPGRADE})) begin
      e.next_state = DIR_I;
      e.next_vec   = '0;
      return e;
    end
    if (unknown) return e;
    // An Upgrade succeeds only for a listed sharer
    if (op == REQ_UPGRADE) begin
      e.next_state = prev.state;
      e.next_vec   = prev.vec;
      if ((prev.state == DIR_S) && ((prev.vec & me) != '0)) begin
        e.next_state = DIR_E;
        e.next_vec   = me;
        e.inv_vec    = prev.vec & ~me;
      end
      return e;
    end
    // I/O reads leave the state alone and forward once to an owner
    if (op == REQ_IO_READ) begin
      e.next_state = prev.state;
      e.next_vec   = prev.vec;
      if (prev.state == DIR_E) begin
        e.fwd = 1;
        for (int a = 0; a < NUM_CACHE_AGENTS; a++) if (prev.vec[a]) e.fwd_tgt = agent_id_t'(a);
      end
      return e;
    end
    case (prev.state)
      DIR_S: begin
        if (op == REQ_READ_SHARED) begin
          e.next_state = DIR_S;
          e.next_vec   = prev.vec | me;
        end else begin
          e.inv_vec = prev.vec & ~me;
        end
      end
      DIR_E: begin
        if (prev.vec != me) begin
          e.fwd = 1;
          for (int a = 0; a < NUM_CACHE_AGENTS; a++) if (prev.vec[a]) e.fwd_tgt = agent_id_t'(a);
          if (op == REQ_READ_SHARED) begin
            e.next_state = DIR_S;
            e.next_vec   = prev.vec | me;
          end
        end
      end
      default: ;
    endcase
    return e;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Tracker model: lookups with or without a speculative read, results, completions and drops
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    dir_lookup_t lookup;
    bit          spec;
  } issue_t;

  issue_t          lk_q                  [          $];
  mem_wr_req_t     wr_q                  [          $];
  int unsigned     data_meta_checked = 0;
  int unsigned     data_meta_wrong = 0;
  mem_rd_req_t     rd_q                  [          $];
  trk_id_t         cmpl_q                [          $];
  bit              cmpl_hold = 0;
  int unsigned     park_count = 0;
  int unsigned     park_err_count = 0;
  err_evt_t        park_err_last;
  int unsigned     reissue_count = 0;
  trk_id_t         reissue_last;
  trk_id_t         drop_q                [          $];
  bit              busy_id               [TRK_ENTRIES];
  bit              have_res              [TRK_ENTRIES];
  dir_result_t     results               [TRK_ENTRIES];
  longint unsigned res_cycle             [TRK_ENTRIES];
  bit              rd_open               [TRK_ENTRIES];
  bit              cmpl_sent             [TRK_ENTRIES];
  bit              has_read              [TRK_ENTRIES];
  bit              rd_accepted           [TRK_ENTRIES];
  dir_lookup_t     lk_of                 [TRK_ENTRIES];
  bit              take_early = 1;
  bit              early_hold = 0;
  mem_rd_req_t     early_held            [          $];
  trk_vec_t        kill_extra = '0;
  bit              prov_held             [TRK_ENTRIES];
  dir_result_t     prov_res              [TRK_ENTRIES];
  longint unsigned prov_cycle            [TRK_ENTRIES];
  bit              was_prov              [TRK_ENTRIES];
  bit              confirmed             [TRK_ENTRIES];
  longint unsigned word_cycle            [TRK_ENTRIES];
  bit              word_clean            [TRK_ENTRIES];
  longint unsigned first_d0_cycle        [TRK_ENTRIES];
  bit              seen_d0               [TRK_ENTRIES];
  int unsigned     prov_count = 0;
  int unsigned     confirm_count = 0;
  int unsigned     replaced_count = 0;
  int unsigned     pass_count = 0;
  int unsigned     miss_count = 0;
  int unsigned     early_count = 0;
  bit              early_taken = 0;
  trk_id_t         early_id;
  int unsigned     evict_count = 0;
  int unsigned     res_count = 0;
  int unsigned     meta_err_count = 0;
  int unsigned     ce_count = 0;
  int unsigned     axi_wr_err_count = 0;
  line_addr_t      meta_err_lines        [          $];
  longint unsigned meta_err_cycles       [          $];
  err_evt_t        meta_sources          [          4];
  int unsigned     state_err_count = 0;
  err_evt_t        state_err_last;
  int unsigned     wait_err_count = 0;
  err_evt_t        wait_err_last;

  assign meta_sources[0] = dir_ras_err;
  assign meta_sources[1] = dir_wb_ras_err;
  assign meta_sources[2] = dir_overflow_ras_err;
  assign meta_sources[3] = dir_meta_ras_err;

  // The taken answer is combinational, so the entry's read is marked away from the clock edge.
  // A speculative read not yet accepted by the memory interface also counts as taken.
  assign trk_dir_rd_taken = dir_trk_rd_valid && take_early
      && (!has_read[dir_trk_rd_id] || !rd_accepted[dir_trk_rd_id])
      && (lk_of[dir_trk_rd_id].opcode inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_IO_READ,
          REQ_ATOMIC});

  // A commit as the tracker takes it: a result that is not provisional, or the held
  // provisional result at its confirmation
  function automatic void take_result(dir_result_t r);
    ref_t    prev;
    expect_t e;
    bit      unknown;
    prev = ref_of(r.line_addr);
    unknown = expect_unknown.exists(r.line_addr) && expect_unknown[r.line_addr];
    if (unknown_either.exists(r.line_addr) && unknown_either[r.line_addr]) begin
      unknown = r.holders_unknown;
      unknown_either[r.line_addr] = 0;
    end
    e = ref_decide(r.opcode, r.req_agent, prev, unknown);
    check(r.holders_unknown == e.unknown, $sformatf(
          "line %h holders unknown %0d", r.line_addr, e.unknown));
    if (!unknown) begin
      check(r.prev_state == prev.state && r.prev_vec == prev.vec, $sformatf(
            "line %h previous state %0d/%h, expected %0d/%h",
            r.line_addr,
            r.prev_state,
            r.prev_vec,
            prev.state,
            prev.vec
            ));
      check(r.fwd == e.fwd && (!e.fwd || r.fwd_tgt == e.fwd_tgt), $sformatf(
            "line %h forward", r.line_addr));
      check(r.inv_vec == e.inv_vec, $sformatf("line %h invalidations", r.line_addr
            ));
    end
    check(r.next_state == e.next_state && r.next_vec == e.next_vec, $sformatf(
          "line %h next state %0d/%h, expected %0d/%h",
          r.line_addr,
          r.next_state,
          r.next_vec,
          e.next_state,
          e.next_vec
          ));
    ref_dir[r.line_addr] = '{state: e.next_state, vec: e.next_vec};
    expect_unknown[r.line_addr] = 0;
    results[r.trk_id] = r;
    res_cycle[r.trk_id] = cycle;
    have_res[r.trk_id] = 1;
    res_count++;
    cmpl_q.push_back(r.trk_id);
    if ((!r.mem_data || r.holders_unknown) && rd_open[r.trk_id]) begin
      drop_q.push_back(r.trk_id);
    end
  endfunction

  // A writeback kills the entries of its line that have not committed
  always_comb begin
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      trk_dir_kill_hit[i] = (wb_trk_kill_valid && busy_id[i] && !have_res[i]
          && (lk_of[i].line_addr == wb_trk_kill_line)) || kill_extra[i];
    end
  end

  always @(negedge clk) begin
    if (early_taken) has_read[early_id] = 1;
    early_taken = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_dir_req_valid  <= 1'b0;
      trk_mem_rd_valid   <= 1'b0;
      trk_dir_cmpl_valid <= 1'b0;
      trk_mem_drop_valid <= 1'b0;
      trk_mem_wr_valid   <= 1'b0;
    end else begin
      // Handshakes of the last cycle
      if (trk_dir_req_valid && dir_trk_req_ready) void'(lk_q.pop_front());
      if (trk_mem_wr_valid && mem_trk_wr_ready) void'(wr_q.pop_front());
      if (trk_mem_rd_valid && mem_trk_rd_ready) begin
        rd_open[trk_mem_rd.trk_id] = 1;
        rd_accepted[trk_mem_rd.trk_id] = 1;
        void'(rd_q.pop_front());
      end
      if (mem_trk_rd_done_valid) rd_open[mem_trk_rd_done_id] = 0;

      // Provisional results are held and commit at their confirmation, or are replaced by the
      // entry's next result
      if (dir_confirm_valid) begin
        check(prov_held[dir_confirm_id], $sformatf("confirmation of entry %0d with a provisional result",
                                                   dir_confirm_id));
        check(cycle >= word_cycle[dir_confirm_id] + 3 && word_clean[dir_confirm_id]
              && cycle >= prov_cycle[dir_confirm_id] + 2, $sformatf(
              "entry %0d confirmed by a clean I word three cycles before", dir_confirm_id));
        if (prov_held[dir_confirm_id]) take_result(prov_res[dir_confirm_id]);
        prov_held[dir_confirm_id] = 0;
        confirmed[dir_confirm_id] = 1;
        confirm_count++;
      end
      if (dir_res_valid && dir_res_prov) begin
        check(!prov_held[dir_res.trk_id] && !was_prov[dir_res.trk_id], $sformatf(
              "one provisional result for entry %0d", dir_res.trk_id));
        check(dir_res.prev_state == DIR_I && dir_res.prev_vec == '0 && !dir_res.hit
              && !dir_res.holders_unknown && dir_res.mem_data && dir_res.data_rsp && !dir_res.fwd
              && dir_res.inv_vec == '0, $sformatf(
              "provisional result for line %h decides from I", dir_res.line_addr));
        check((dir_res.opcode == REQ_IO_READ) ? dir_res.next_state == DIR_I :
              (dir_res.next_state == DIR_E && dir_res.next_vec == agent_vec_t'(1) << dir_res.req_agent),
              $sformatf("provisional result for line %h installs what I gives", dir_res.line_addr));
        prov_held[dir_res.trk_id] = 1;
        prov_res[dir_res.trk_id] = dir_res;
        prov_cycle[dir_res.trk_id] = cycle;
        was_prov[dir_res.trk_id] = 1;
        prov_count++;
      end else if (dir_res_valid) begin
        if (prov_held[dir_res.trk_id]) begin
          check(dir_res.way == prov_res[dir_res.trk_id].way
                || prov_res[dir_res.trk_id].opcode == REQ_IO_READ, $sformatf(
                "replay of line %h writes the provisional way", dir_res.line_addr));
          replaced_count++;
        end
        prov_held[dir_res.trk_id] = 0;
        take_result(dir_res);
      end
      if (mem_dir_meta_valid && !mem_dir_meta.stale) begin
        word_cycle[mem_dir_meta.trk_id] = cycle;
        word_clean[mem_dir_meta.trk_id] = !mem_dir_meta.err && !mem_dir_meta.meta_only
            && (mem_dir_meta.meta == meta_code(DIR_I, '0));
      end
      if (u_pipe.valid_d0 && !seen_d0[u_pipe.lookup_d0.trk_id]) begin
        seen_d0[u_pipe.lookup_d0.trk_id] = 1;
        first_d0_cycle[u_pipe.lookup_d0.trk_id] = cycle;
      end
      if (dir_perf[PERF_DIR_PASS]) pass_count++;
      if (dir_perf[PERF_DIR_MISS]) miss_count++;

      // Metadata written back must be the line's state at eviction
      // A data write carries the state its transaction committed
      if (awvalid && awready && (awlen != 0)) begin
        ref_t r;
        r = ref_of(awaddr[AXI_ADDR_W-1:LINE_OFS_W]);
        data_meta_checked++;
        if (awuser != meta_code(r.state, r.vec)) data_meta_wrong++;
      end
      if (awvalid && awready && (awlen == 0)) begin
        ref_t r;
        r = ref_of(awaddr[AXI_ADDR_W-1:LINE_OFS_W]);
        if (awuser != meta_code(r.state, r.vec)) wb_meta_mismatch++;
      end

      // Errors
      // each source is one event, and all of them may report in one cycle
      foreach (meta_sources[k]) begin
        if (meta_sources[k].hit[ERR_META]) begin
          meta_err_count++;
          meta_err_lines.push_back(meta_sources[k].line_addr);
          meta_err_cycles.push_back(cycle);
        end
      end
      if (dir_ras_err.hit[ERR_DIR_CE]) ce_count++;
      if (mem_wr_ras_err.hit[ERR_AXI_WR]) axi_wr_err_count++;
      if (dir_meta_ras_err.hit != '0) begin
        state_err_count++;
        state_err_last = dir_meta_ras_err;
      end
      if (dir_wait_ras_err.hit != '0) begin
        wait_err_count++;
        wait_err_last = dir_wait_ras_err;
      end

      // Park table errors. The tracker issues a dropped lookup again from its own copy.
      if (dir_perf[PERF_DIR_PARK]) park_count++;
      if (dir_park_ras_err.hit != '0) begin
        park_err_count++;
        park_err_last = dir_park_ras_err;
      end
      if (dir_trk_reissue_valid) begin
        reissue_count++;
        reissue_last = dir_trk_reissue_id;
        lk_q.push_back('{lookup: lk_of[dir_trk_reissue_id], spec: has_read[dir_trk_reissue_id]});
      end

      // The head's read asked for by a waiting lookup, taken as the tracker takes it: only for a
      // read-type request that has no read of its own in this use
      if (trk_dir_rd_taken && !has_read[dir_trk_rd_id]) begin
        early_taken = 1;
        early_id = dir_trk_rd_id;
        early_count++;
        if (early_hold)
          early_held.push_back('{trk_id: dir_trk_rd_id, line_addr: lk_of[dir_trk_rd_id].line_addr,
                                 spec: 1'b1, meta_only: 1'b0});
        else
          rd_q.push_back('{trk_id: dir_trk_rd_id, line_addr: lk_of[dir_trk_rd_id].line_addr,
                           spec: 1'b1, meta_only: 1'b0});
      end
      if (dir_perf[PERF_EVICT]) evict_count++;

      // Completions and drops, one each per cycle
      trk_dir_cmpl_valid <= 1'b0;
      if ((cmpl_q.size() > 0) && !cmpl_hold) begin
        trk_dir_cmpl_valid <= 1'b1;
        trk_dir_cmpl_id    <= cmpl_q[0];
        cmpl_sent[cmpl_q[0]] = 1;
        void'(cmpl_q.pop_front());
      end
      trk_mem_drop_valid <= 1'b0;
      if (drop_q.size() > 0) begin
        trk_mem_drop_valid <= 1'b1;
        trk_mem_drop_id    <= drop_q.pop_front();
      end

      // Entries free again once completed with no read left
      for (int i = 0; i < TRK_ENTRIES; i++) begin
        if (busy_id[i] && have_res[i] && cmpl_sent[i] && !rd_open[i]) busy_id[i] = 0;
      end

      // Outputs
      trk_dir_req_valid <= (lk_q.size() > 0);
      if (lk_q.size() > 0) trk_dir_req <= lk_q[0].lookup;
      trk_mem_wr_valid <= (wr_q.size() > 0);
      if (wr_q.size() > 0) trk_mem_wr <= wr_q[0];
      trk_mem_rd_valid <= (rd_q.size() > 0);
      if (rd_q.size() > 0) trk_mem_rd <= rd_q[0];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Test helpers, called at the falling edge
  // ---------------------------------------------------------------------------------------------

  function automatic line_addr_t line_in_set(int unsigned set, int unsigned n);
    line_addr_t line;
    line = '0;
    // the index's upper three-bit groups fold into the bank bits, and the fold is its own inverse
    line[12:4] = {set[8:3], set[2:0] ^ set[5:3] ^ set[8:6]};
    line[41:22] = n[19:0] + 20'd1;
    return line;
  endfunction

  function automatic int free_id();
    for (int i = 0; i < TRK_ENTRIES; i++) if (!busy_id[i]) return i;
    return -1;
  endfunction

  function automatic void clear_prov(trk_id_t id);
    prov_held[id] = 0;
    was_prov[id] = 0;
    confirmed[id] = 0;
    seen_d0[id] = 0;
    word_clean[id] = 0;
    word_cycle[id] = 0;
  endfunction

  task automatic issue(input req_opcode_e op, input int unsigned agent, input line_addr_t line,
                       input bit spec, output trk_id_t id);
    int found;
    found = free_id();
    while (found < 0) begin
      @(negedge clk);
      found = free_id();
    end
    id = trk_id_t'(found);
    issue_on(id, op, agent, line, spec);
  endtask

  task automatic issue_on(input trk_id_t id, input req_opcode_e op, input int unsigned agent,
                          input line_addr_t line, input bit spec);
    busy_id[id] = 1;
    have_res[id] = 0;
    cmpl_sent[id] = 0;
    has_read[id] = spec;
    rd_accepted[id] = 0;
    clear_prov(id);
    lk_of[id] = '{trk_id: id, opcode: op, req_agent: agent_id_t'(agent), req_txn: '0,
                  line_addr: line};
    lk_q.push_back('{
                   lookup: '{
                       trk_id: id,
                       opcode: op,
                       req_agent: agent_id_t'(agent),
                       req_txn: '0,
                       line_addr: line
                   },
                   spec: spec});
    if (spec) rd_q.push_back('{trk_id: id, line_addr: line, spec: 1'b1, meta_only: 1'b0});
  endtask

  // The entry's speculative read goes out now and its lookup only when released, as for a head
  // whose lookup queues in the tracker
  task automatic issue_read_first(input req_opcode_e op, input int unsigned agent,
                                  input line_addr_t line, output trk_id_t id);
    int found;
    found = free_id();
    while (found < 0) begin
      @(negedge clk);
      found = free_id();
    end
    id = trk_id_t'(found);
    busy_id[id] = 1;
    have_res[id] = 0;
    cmpl_sent[id] = 0;
    has_read[id] = 1;
    rd_accepted[id] = 0;
    clear_prov(id);
    lk_of[id] = '{trk_id: id, opcode: op, req_agent: agent_id_t'(agent), req_txn: '0,
                  line_addr: line};
    rd_q.push_back('{trk_id: id, line_addr: line, spec: 1'b1, meta_only: 1'b0});
  endtask

  task automatic release_lookup(input trk_id_t id);
    lk_q.push_back('{lookup: lk_of[id], spec: 1'b1});
  endtask

  task automatic wait_result(input trk_id_t id, input int unsigned limit, output bit ok);
    int unsigned waited;
    waited = 0;
    while (!have_res[id] && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    ok = have_res[id];
  endtask

  task automatic lookup(input req_opcode_e op, input int unsigned agent, input line_addr_t line,
                        input bit spec, output dir_result_t res);
    trk_id_t id;
    bit ok;
    issue(op, agent, line, spec, id);
    wait_result(id, 2000, ok);
    check(ok, $sformatf("result for line %h", line));
    res = results[id];
  endtask

  task automatic quiesce();
    int unsigned waited;
    waited = 0;
    while (waited < 5000) begin
      bit idle;
      idle = (lk_q.size() == 0) && (rd_q.size() == 0) && (cmpl_q.size() == 0);
      for (int i = 0; i < TRK_ENTRIES; i++) idle &= !busy_id[i];
      idle &= (b_jobs.size() == 0) && (rd_jobs.size() == 0) && (aw_jobs.size() == 0);
      // Writebacks still queued in the slice, for pacing only
      idle &= (u_pipe.u_wb.used_q == 0);
      if (idle) break;
      @(negedge clk);
      waited++;
    end
    repeat (30) @(negedge clk);
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    mem_meta.delete();
    ar_count.delete();
    ar_meta_count.delete();
    aw_meta_count.delete();
    rresp_err_left.delete();
    rresp_err_ruser.delete();
    bresp_err_left.delete();
    ref_dir.delete();
    expect_unknown.delete();
    unknown_either.delete();
    lk_q.delete();
    rd_q.delete();
    wr_q.delete();
    cmpl_q.delete();
    drop_q.delete();
    meta_err_lines.delete();
    meta_err_cycles.delete();
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      busy_id[i]   = 0;
      have_res[i]  = 0;
      rd_open[i]   = 0;
      cmpl_sent[i] = 0;
      has_read[i]  = 0;
      rd_accepted[i] = 0;
      clear_prov(trk_id_t'(i));
    end
    prov_count = 0;
    confirm_count = 0;
    replaced_count = 0;
    pass_count = 0;
    miss_count = 0;
    take_early = 1;
    early_hold = 0;
    cmpl_hold = 0;
    early_held.delete();
    kill_extra = '0;
    dir_stall = 1'b0;
    early_count = 0;
    evict_count = 0;
    cfg = '0;
    read_latency = 20;
    write_latency = 20;
    meta_err_count = 0;
    ce_count = 0;
    axi_wr_err_count = 0;
    state_err_count = 0;
    wait_err_count = 0;
    reissue_count = 0;
    ar_total = 0;
    wb_meta_mismatch = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (InitCycles + 4) @(negedge clk);
  endtask

  function automatic int unsigned count_of(ref int unsigned counts[line_addr_t], line_addr_t line);
    return counts.exists(line) ? counts[line] : 0;
  endfunction

  // Fill one set with eight lines, each E of its own agent and dirty in the cache
  task automatic fill_set(input int unsigned set, input int unsigned first);
    dir_result_t res;
    for (int n = 0; n < MD_WAYS; n++) begin
      lookup(REQ_READ_SHARED, n, line_in_set(set, first + n), 1'b1, res);
    end
    quiesce();
  endtask

  // Metadata-only writes seen so far, and their lines
  function automatic int unsigned wb_writes_total();
    int unsigned total;
    total = 0;
    foreach (aw_meta_count[line]) total += aw_meta_count[line];
    return total;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------------

  task automatic test_init();
    int unsigned waited;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n  = 1'b1;
    waited = 0;
    while (!dir_ing_init_done && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
    check(dir_ing_init_done && waited >= InitCycles - 1 && waited <= InitCycles + 2, $sformatf(
          "init sweep takes %0d cycles", waited));
    check(dir_trk_req_ready, "lookups taken after the sweep");
  endtask

  task automatic test_miss_install_hit();
    dir_result_t res;
    line_addr_t  b;
    line_addr_t  a;
    reset_all();

    // Miss on a line memory holds S{3,4}: state from RUSER, one read, entry installed
    b = line_in_set(5, 0);
    mem_meta[b] = meta_code(DIR_S, 16'h0018);
    ref_dir[b] = '{state: DIR_S, vec: 16'h0018};
    lookup(REQ_READ_SHARED, 5, b, 1'b1, res);
    check(!res.hit, "first lookup of a line misses the directory cache");
    check(count_of(ar_count, b) == 1 && count_of(ar_meta_count, b) == 0,
          "a miss with a speculative read reads its line once");

    // Hit on the installed entry
    lookup(REQ_READ_UNIQUE, 6, b, 1'b1, res);
    check(res.hit, "second lookup hits the installed entry");
    quiesce();
    check(count_of(ar_count, b) == 2 && count_of(ar_meta_count, b) == 0,
          "the hit used only its own speculative read");

    // Forward from a hit on E
    a = line_in_set(6, 0);
    lookup(REQ_READ_SHARED, 1, a, 1'b1, res);
    lookup(REQ_READ_SHARED, 2, a, 1'b1, res);
    check(res.hit && res.fwd && res.fwd_tgt == 1, "hit on E(1) forwards to agent 1");
    quiesce();
  endtask

  task automatic test_no_spec_read();
    dir_result_t res;
    line_addr_t  c;
    line_addr_t  d;
    reset_all();

    // A woken read head has no read of its own: the tracker issues its line read at the first
    // pass, and that one read decides the request and brings the data
    c = line_in_set(7, 0);
    mem_meta[c] = meta_code(DIR_E, 16'h0080);
    ref_dir[c] = '{state: DIR_E, vec: 16'h0080};
    lookup(REQ_READ_SHARED, 2, c, 1'b0, res);
    check(res.fwd && res.fwd_tgt == 7, "state from the head's own line read forwards to the owner");
    check(early_count == 1, $sformatf("the tracker is asked once for the head's read, saw %0d",
                                      early_count));
    check(count_of(ar_count, c) == 1 && count_of(ar_meta_count, c) == 0,
          "a woken read head reads its line exactly once");
    quiesce();

    d = line_in_set(8, 0);
    mem_meta[d] = meta_code(DIR_S, 16'h000a);
    ref_dir[d] = '{state: DIR_S, vec: 16'h000a};
    lookup(REQ_READ_SHARED, 4, d, 1'b0, res);
    check(res.mem_data && !res.fwd, "a read of an S line takes memory data");
    check(count_of(ar_count, d) == 1 && count_of(ar_meta_count, d) == 0,
          "the line read serves both the decision and the data");
    quiesce();

    // When the tracker takes no read (an Upgrade, Victim or I/O write head), the pipeline
    // reads the metadata alone
    take_early = 1'b0;
    c = line_in_set(9, 0);
    mem_meta[c] = meta_code(DIR_E, 16'h0040);
    ref_dir[c] = '{state: DIR_E, vec: 16'h0040};
    lookup(REQ_READ_SHARED, 2, c, 1'b0, res);
    check(res.fwd && res.fwd_tgt == 6, "state from a metadata-only read forwards to the owner");
    check(count_of(ar_meta_count, c) == 1 && count_of(ar_count, c) == 0,
          "exactly one metadata-only read for a head the tracker reads nothing for");
    quiesce();
  endtask

  task automatic test_inject_meta();
    dir_result_t res;
    line_addr_t  line;
    reset_all();

    // INJECT.META: the next metadata word from memory arrives uncorrectable, so the miss that
    // decides from it broadcasts and ERR_META logs its line
    line = line_in_set(23, 0);
    mem_meta[line] = meta_code(DIR_E, 16'h0010);
    ref_dir[line] = '{state: DIR_E, vec: 16'h0010};
    cfg.inject_meta = 1'b1;
    @(negedge clk);
    cfg.inject_meta = 1'b0;
    repeat (5) @(negedge clk);
    expect_unknown[line] = 1;
    lookup(REQ_READ_SHARED, 5, line, 1'b1, res);
    check(res.holders_unknown && res.invwb_vec == '1,
          "a miss on injected metadata sends InvWb to all");
    check(meta_err_count == 1 && meta_err_lines.size() == 1 && meta_err_lines[0] == line,
          "the injected metadata error is logged once with the line");
    check(ce_count == 0, "an injected metadata error is not corrected");
    quiesce();

    // One word only: the next miss decides from its metadata
    line = line_in_set(24, 0);
    mem_meta[line] = meta_code(DIR_E, 16'h0040);
    ref_dir[line] = '{state: DIR_E, vec: 16'h0040};
    lookup(REQ_READ_SHARED, 5, line, 1'b1, res);
    check(!res.holders_unknown && res.fwd && res.fwd_tgt == 6,
          "the miss after the injected one decides from memory");
    check(meta_err_count == 1, "injection corrupts one word");
    quiesce();
  endtask

  task automatic test_streaming();
    trk_id_t ids[64];
    line_addr_t lines[64];
    bit ok;
    bit all_ok;
    int unsigned one_read;
    longint unsigned start;
    longint unsigned last;
    reset_all();
    read_latency = 100;

    // 64 misses back to back, memory holding a mix of states
    for (int n = 0; n < 64; n++) begin
      lines[n] = line_in_set(n * 7 % MD_SETS, n);
      case (n % 3)
        0: ref_dir[lines[n]] = '{state: DIR_I, vec: '0};
        1: ref_dir[lines[n]] = '{state: DIR_S, vec: agent_vec_t'(n) | 16'h0100};
        default: ref_dir[lines[n]] = '{state: DIR_E, vec: 16'h0001 << (n % 16)};
      endcase
      mem_meta[lines[n]] = meta_code(ref_dir[lines[n]].state, ref_dir[lines[n]].vec);
    end
    start = cycle;
    for (int n = 0; n < 64; n++) begin
      issue(REQ_READ_UNIQUE, (n + 3) % 16, lines[n], 1'b1, ids[n]);
    end
    all_ok = 1;
    last   = 0;
    for (int n = 0; n < 64; n++) begin
      wait_result(ids[n], 3000, ok);
      all_ok &= ok;
      if (ok && res_cycle[ids[n]] > last) last = res_cycle[ids[n]];
    end
    check(all_ok, "every streaming miss commits");
    quiesce();
    one_read = 0;
    for (int n = 0; n < 64; n++) begin
      one_read += (count_of(ar_count, lines[n]) == 1 && count_of(ar_meta_count, lines[n]) == 0);
    end
    check(one_read == 64, $sformatf(
          "%0d of 64 streaming misses read their line exactly once", one_read));
    check(ar_total == 64, $sformatf("%0d AXI reads for 64 lines", ar_total));
    check(last - start < read_latency + 200, $sformatf(
          "64 misses commit within %0d cycles of the first", last - start));
  endtask

  task automatic test_early_meta();
    trk_id_t own_ids[MD_WAYS];
    trk_id_t other_id;
    line_addr_t other;
    line_addr_t victim;
    int unsigned victim_n;
    int unsigned waited;
    dir_result_t res;
    bit ok;
    bit all_ok;
    reset_all();

    // Reads of a line outside the set and of the eight dirty lines of set 15 return before their
    // lookups start
    fill_set(15, 0);
    other = line_in_set(70, 0);
    mem_meta[other] = meta_code(DIR_S, 16'h0006);
    ref_dir[other] = '{state: DIR_S, vec: 16'h0006};
    issue_read_first(REQ_READ_SHARED, 9, other, other_id);
    for (int n = 0; n < MD_WAYS; n++) begin
      issue_read_first(REQ_READ_SHARED, 10, line_in_set(15, n), own_ids[n]);
    end
    repeat (read_latency + 40) @(negedge clk);

    // A ninth line writes one of the eight back, and that writeback reaches its B
    lookup(REQ_READ_SHARED, 11, line_in_set(15, 8), 1'b1, res);
    waited = 0;
    while ((wb_writes_total() == 0 || u_pipe.u_wb.used_q != 0) && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    check(wb_writes_total() == 1, "the ninth line writes one victim back");
    victim = '0;
    victim_n = 0;
    foreach (aw_meta_count[line]) victim = line;
    for (int n = 0; n < MD_WAYS; n++) if (line_in_set(15, n) == victim) victim_n = n;

    // Every lookup decides from the right state (checked against the reference on each result)
    release_lookup(other_id);
    for (int n = 0; n < MD_WAYS; n++) release_lookup(own_ids[n]);
    all_ok = 1;
    wait_result(other_id, 2000, ok);
    all_ok &= ok;
    for (int n = 0; n < MD_WAYS; n++) begin
      wait_result(own_ids[n], 2000, ok);
      all_ok &= ok;
    end
    check(all_ok, "every held lookup commits");
    check(count_of(ar_count, other) == 1 && count_of(ar_meta_count, other) == 0,
          "metadata that arrived before a writeback of another line still decides");
    check(ok && results[own_ids[victim_n]].fwd && results[own_ids[victim_n]].fwd_tgt == victim_n,
          "the written-back line forwards to its owner");
    check(count_of(ar_meta_count, victim) == 1, $sformatf(
          "metadata older than its line's writeback is dropped and read again, saw %0d reads",
          count_of(ar_meta_count, victim)));
    quiesce();
  endtask

  task automatic test_writeback_queue();
    dir_result_t res;
    line_addr_t victim;
    line_addr_t fresh;
    bit found;
    int unsigned writes;
    reset_all();
    write_latency = 300;

    // A ninth line in a full set of dirty entries writes one victim's state back
    fill_set(9, 0);
    fresh = line_in_set(9, 8);
    lookup(REQ_READ_SHARED, 9, fresh, 1'b1, res);
    repeat (10) @(negedge clk);
    writes = wb_writes_total();
    check(writes == 1, $sformatf("one metadata writeback for one eviction, saw %0d", writes));
    check(evict_count == 1, $sformatf("EVICT counts the one dirty victim, saw %0d", evict_count));
    check(wb_meta_mismatch == 0, "written-back metadata is the victim's state");
    found  = 0;
    victim = '0;
    foreach (aw_meta_count[line]) begin
      victim = line;
      found  = 1;
    end

    // While its B is out, the victim's lookup takes the state from the writeback queue
    if (found) begin
      longint unsigned start;
      start = cycle;
      lookup(REQ_READ_SHARED, 12, victim, 1'b1, res);
      check(cycle - start < 100, $sformatf(
            "lookup of a line in the writeback queue commits in %0d cycles, before the B",
            cycle - start
            ));
      check(!res.hit && res.fwd, "state from the writeback queue forwards to the owner");
    end
    quiesce();
    check(found && mem_meta_of(victim) != '0, "memory holds the victim's metadata after the B");
    check(wb_meta_mismatch == 0, "every written-back word matches the reference");
  endtask

  task automatic test_retry_and_unknown();
    dir_result_t res;
    line_addr_t  victim;
    int unsigned writes;
    reset_all();

    // One error response: the writeback is sent again and succeeds
    fill_set(11, 0);
    for (int n = 0; n < 9; n++) bresp_err_left[line_in_set(11, n)] = 1;
    lookup(REQ_READ_SHARED, 9, line_in_set(11, 8), 1'b1, res);
    quiesce();
    writes = wb_writes_total();
    check(writes == 2, $sformatf("a failed metadata write is sent twice, saw %0d", writes));
    check(meta_err_count == 0, "a write that succeeds on retry logs no metadata error");
    foreach (aw_meta_count[line]) victim = line;
    check(mem_meta_of(victim) == meta_code(ref_of(victim).state, ref_of(victim).vec),
          "the retried write lands in memory");

    // Two error responses: the line becomes holders-unknown and its next miss broadcasts
    reset_all();
    fill_set(12, 0);
    for (int n = 0; n < 9; n++) bresp_err_left[line_in_set(12, n)] = 2;
    lookup(REQ_READ_SHARED, 9, line_in_set(12, 8), 1'b1, res);
    quiesce();
    check(wb_writes_total() == 2, "a write failing twice is sent exactly twice");
    check(meta_err_count == 1, $sformatf("one metadata error logged, saw %0d", meta_err_count));
    victim = '0;
    foreach (aw_meta_count[line]) victim = line;
    check(meta_err_lines.size() == 1 && meta_err_lines[0] == victim,
          "the error log names the line");
    expect_unknown[victim] = 1;
    lookup(REQ_READ_SHARED, 3, victim, 1'b1, res);
    check(res.holders_unknown && res.invwb_vec == '1, "the failed line's miss sends InvWb to all");
    quiesce();

    // Without an overflow, a miss on a line that never failed decides from memory
    lookup(REQ_READ_SHARED, 4, line_in_set(40, 0), 1'b1, res);
    check(!res.holders_unknown, "a miss on a line never written back is not broadcast");
    quiesce();
  endtask

  task automatic test_overflow();
    dir_result_t res;
    reset_all();

    // Nine lines fail twice: eight fill the table and the ninth sets the overflow flag
    fill_set(13, 0);
    for (int n = 0; n < 32; n++) bresp_err_left[line_in_set(13, n)] = 2;
    for (int n = 8; n < 17; n++) begin
      lookup(REQ_READ_SHARED, n % 16, line_in_set(13, n), 1'b1, res);
      quiesce();
    end
    check(meta_err_count == 10, $sformatf(
          "nine failed lines and the overflow are logged, saw %0d", meta_err_count));

    // From now on every miss takes the broadcast flow, and hits do not
    expect_unknown[line_in_set(50, 0)] = 1;
    lookup(REQ_READ_SHARED, 1, line_in_set(50, 0), 1'b1, res);
    check(res.holders_unknown, "after the overflow a miss broadcasts");
    lookup(REQ_READ_SHARED, 2, line_in_set(50, 0), 1'b1, res);
    check(res.hit && !res.holders_unknown, "after the overflow a hit decides as usual");
    quiesce();
  endtask

  task automatic test_data_write_meta();
    dir_result_t res;
    trk_id_t id;
    bit ok;
    line_addr_t line;
    reset_all();

    // FwdShared to a dirty owner: the written-back line carries S{owner, requester} on AWUSER
    line = line_in_set(30, 0);
    mem_meta[line] = meta_code(DIR_E, 16'h0020);
    ref_dir[line] = '{state: DIR_E, vec: 16'h0020};
    issue(REQ_READ_SHARED, 9, line, 1'b1, id);
    wait_result(id, 2000, ok);
    check(ok && results[id].fwd, "read of an E line forwards");
    wr_q.push_back('{trk_id: id, line_addr: line, be: '1, meta_valid: 1'b0, meta_only: 1'b0,
                   meta: '0});
    quiesce();
    check(data_meta_checked == 1 && data_meta_wrong == 0,
          "a data write carries its transaction's committed state on AWUSER");
    check(mem_meta_of(line) == meta_code(DIR_S, 16'h0220), "memory holds S{5, 9} after the write");
  endtask

  // A dirty Victim's data write leaves its line in I and is memory's only record of that. An error
  // response sends it once more as a metadata-only write, and a second one puts the line in the
  // holders-unknown table. The memory keeps its old metadata on an error response.
  task automatic test_data_write_retry();
    dir_result_t res;
    trk_id_t id;
    bit ok;
    line_addr_t line;
    reset_all();

    for (int unsigned fails = 1; fails <= 2; fails++) begin
      line = line_in_set(32 + fails, 0);
      mem_meta[line] = meta_code(DIR_E, 16'h0020);
      ref_dir[line] = '{state: DIR_E, vec: 16'h0020};
      issue(REQ_VICTIM_DIRTY, 5, line, 1'b0, id);
      wait_result(id, 2000, ok);
      check(ok && results[id].mem_write && results[id].next_state == DIR_I, $sformatf(
            "line %h: the owner's dirty Victim writes the line and leaves it in I", line));
      bresp_err_left[line] = fails;
      wr_q.push_back('{trk_id: id, line_addr: line, be: '1, meta_valid: 1'b0, meta_only: 1'b0,
                     meta: '0});
      while (wr_q.size() != 0 || u_mem.u_pwt.pend_cnt_q != 0) @(negedge clk);
      quiesce();
      check(count_of(aw_meta_count, line) == 1, $sformatf(
            "%0d failures: the data write is sent once more without data, saw %0d", fails,
            count_of(aw_meta_count, line)));
      check(axi_wr_err_count == fails, $sformatf(
            "%0d failures: %0d write errors logged", fails, axi_wr_err_count));
      if (fails == 1) begin
        check(mem_meta_of(line) == meta_code(DIR_I, '0), "the retry leaves I in memory");
        check(meta_err_count == 0, "a data write that succeeds on retry logs no metadata error");
        lookup(REQ_READ_SHARED, 9, line, 1'b1, res);
        check(!res.holders_unknown && res.prev_state == DIR_I,
              "the next miss decides from the retried I");
      end else begin
        check(mem_meta_of(line) == meta_code(DIR_E, 16'h0020), "memory kept the owner");
        check(meta_err_count == 1 && meta_err_lines[0] == line,
              "a data write failing twice logs its line as a metadata error");
        expect_unknown[line] = 1;
        lookup(REQ_READ_SHARED, 9, line, 1'b1, res);
        check(res.holders_unknown && res.invwb_vec == '1,
              "the next miss of a line whose data write failed twice sends InvWb to all");
      end
      quiesce();
      axi_wr_err_count = 0;
    end
  endtask

  task automatic test_meta_errors();
    dir_result_t res;
    line_addr_t line;
    logic [23:0] code;
    reset_all();

    // A single-bit error is corrected and counted
    line = line_in_set(20, 0);
    ref_dir[line] = '{state: DIR_E, vec: 16'h0004};
    code = meta_code(DIR_E, 16'h0004);
    mem_meta[line] = code ^ 24'h000100;
    lookup(REQ_READ_SHARED, 5, line, 1'b1, res);
    check(!res.holders_unknown && res.fwd && res.fwd_tgt == 2, "corrected metadata decides");
    check(ce_count == 1, "the corrected metadata is logged");

    // An uncorrectable word takes the broadcast flow and is logged
    line = line_in_set(21, 0);
    mem_meta[line] = meta_code(DIR_S, 16'h0003) ^ 24'h000101;
    expect_unknown[line] = 1;
    lookup(REQ_READ_SHARED, 5, line, 1'b1, res);
    check(res.holders_unknown, "uncorrectable metadata broadcasts");
    check(meta_err_count == 1, "uncorrectable metadata is logged");

    // A read error response does the same, whatever RUSER carries
    line = line_in_set(22, 0);
    mem_meta[line] = '0;
    rresp_err_left[line] = 1;
    expect_unknown[line] = 1;
    lookup(REQ_READ_UNIQUE, 6, line, 1'b1, res);
    check(res.holders_unknown, "a read error on the state-supplying read broadcasts");
    check(meta_err_count == 2, "the read error is logged as a metadata error");
    quiesce();
  endtask

  // A lookup on uncorrectable metadata and a metadata write failing for the second time are two
  // ERR_META events even in one cycle, each with its own line. A first round measures how far
  // apart they are, and the later rounds start the lookup that much later.
  task automatic meta_round(input int unsigned delay, output longint bad_cycle,
                            output longint victim_cycle);
    dir_result_t res_evict;
    dir_result_t res_bad;
    line_addr_t  bad;
    line_addr_t  victim;
    reset_all();
    fill_set(14, 0);
    for (int n = 0; n < 9; n++) bresp_err_left[line_in_set(14, n)] = 2;
    bad = line_in_set(31, 0);
    mem_meta[bad] = meta_code(DIR_S, 16'h0003) ^ 24'h000101;
    expect_unknown[bad] = 1;
    fork
      lookup(REQ_READ_SHARED, 9, line_in_set(14, 8), 1'b1, res_evict);
      begin
        repeat (delay) @(negedge clk);
        lookup(REQ_READ_SHARED, 5, bad, 1'b1, res_bad);
      end
    join
    quiesce();
    victim = '0;
    foreach (aw_meta_count[line]) victim = line;
    bad_cycle = -1;
    victim_cycle = -1;
    foreach (meta_err_lines[i]) begin
      if (meta_err_lines[i] == bad) bad_cycle = longint'(meta_err_cycles[i]);
      if (meta_err_lines[i] == victim) victim_cycle = longint'(meta_err_cycles[i]);
    end
    check(meta_err_count == 2, $sformatf(
          "delay %0d: %0d metadata errors logged for a bad word and a failed write",
          delay,
          meta_err_count
          ));
    check(bad_cycle >= 0 && victim_cycle >= 0, $sformatf(
          "delay %0d: the errors do not name the bad line and the victim", delay));
  endtask

  task automatic test_meta_same_cycle();
    longint bad_cycle;
    longint victim_cycle;
    longint gap;
    int unsigned together;
    together = 0;
    meta_round(0, bad_cycle, victim_cycle);
    gap = victim_cycle - bad_cycle;
    check(gap > 2, $sformatf("the failed write came %0d cycles after the bad word", gap));
    for (longint delay = gap - 2; delay <= gap + 2; delay++) begin
      if (delay < 0) continue;
      meta_round(32'(delay), bad_cycle, victim_cycle);
      if (bad_cycle == victim_cycle && bad_cycle >= 0) together++;
    end
    check(together > 0, "no round brought the two errors into one cycle");
  endtask

  // A head whose claimed line read is given up to a writeback of its line needs a
  // metadata-only read, while a replay held by a stalled D0 keeps that read from starting. The
  // claimed read still brings the metadata, so the head replays and commits in a run of replays
  // before its own read is issued. Its tracker entry must serve the next request all the same.
  task automatic test_commit_before_own_read();
    localparam int unsigned Heads = 13;
    localparam int unsigned Claimed = 4;
    line_addr_t lines[Heads];
    line_addr_t reuse;
    bit ok;
    bit all_ok;
    reset_all();
    read_latency = 40;
    early_hold = 1'b1;

    for (int n = 0; n < Heads; n++) begin
      lines[n] = line_in_set(60 + n, 0);
      ref_dir[lines[n]] = '{state: DIR_S, vec: agent_vec_t'(16'h0003 << n)};
      mem_meta[lines[n]] = meta_code(DIR_S, agent_vec_t'(16'h0003 << n));
    end
    reuse = line_in_set(80, 0);
    ref_dir[reuse] = '{state: DIR_E, vec: 16'h0200};
    mem_meta[reuse] = meta_code(DIR_E, 16'h0200);

    // Every first pass waits, and the tracker claims the read of the head without one
    for (int n = 0; n < Heads; n++) begin
      issue_on(trk_id_t'(n), REQ_READ_SHARED, 15 - n, lines[n], n != Claimed);
    end
    while (lk_q.size() != 0 || early_held.size() == 0) @(negedge clk);
    repeat (6) @(negedge clk);
    check(!have_res[Claimed] && early_held.size() == 1, "the head without a read is waiting");

    // D0 stalls while the other reads return, so one replay is held and the rest queue
    dir_stall = 1'b1;
    repeat (read_latency + 2 * Heads + 20) @(negedge clk);

    // A writeback of the head's line gives up the claim, and the claimed read goes out anyway
    kill_extra[Claimed] = 1'b1;
    @(negedge clk);
    kill_extra[Claimed] = 1'b0;
    rd_q.push_back(early_held.pop_front());
    repeat (read_latency + 20) @(negedge clk);
    dir_stall = 1'b0;

    all_ok = 1'b1;
    for (int n = 0; n < Heads; n++) begin
      wait_result(trk_id_t'(n), 2000, ok);
      all_ok &= ok;
    end
    check(all_ok, "every waiting head commits after the stall");
    quiesce();
    check(count_of(ar_meta_count, lines[Claimed]) == 0,
          "the head commits before its own metadata read is issued");

    // The same tracker entry takes a new request
    issue_on(trk_id_t'(Claimed), REQ_READ_SHARED, 3, reuse, 1'b1);
    wait_result(trk_id_t'(Claimed), 2000, ok);
    check(ok, "an entry that committed before its own metadata read left serves the next request");
    check(ok && results[Claimed].fwd && results[Claimed].fwd_tgt == 9,
          "the next request decides from its own line's metadata");
    quiesce();
  endtask

  // A checked register file row with a run of adjacent columns inverted. The row must pass the
  // package's group check before and fail it after.
  function automatic logic [RF_ROW_W-1:0] flipped_row(logic [RF_ROW_W-1:0] row, int first,
                                                      int width);
    check(rf_group_parity(row) == '0, "row stored with even groups");
    for (int column = first; column < first + width; column++) begin
      row[column] = !row[column];
    end
    check(rf_group_parity(row) != '0, $sformatf(
          "%0d flipped bits from column %0d fail the group check", width, first));
    return row;
  endfunction

  // Park table parity, expected from the interface specification: a miss parked in a set of busy
  // ways whose row fails its check at the replay is dropped, logged as ERR_DIR_CE with its
  // tracker entry in the line field and agent 31, and looked up again from the tracker's copy
  task automatic test_park_error(input bit injected);
    trk_id_t     ids[MD_WAYS];
    trk_id_t     id;
    line_addr_t  line;
    bit          ok;
    int unsigned errs;
    int unsigned reissues;
    int unsigned parks;
    int unsigned waited;
    reset_all();
    cmpl_hold = 1;
    for (int n = 0; n < MD_WAYS; n++) begin
      issue(REQ_READ_SHARED, n, line_in_set(5, 100 + n), 1'b1, ids[n]);
      wait_result(ids[n], 2000, ok);
      check(ok, "set filled with busy ways");
    end
    errs = park_err_count;
    reissues = reissue_count;
    parks = park_count;
    if (injected) begin
      cfg.inject_park = 1'b1;
      @(negedge clk);
      cfg.inject_park = 1'b0;
    end
    line = line_in_set(5, 200);
    issue(REQ_READ_SHARED, 9, line, 1'b1, id);
    waited = 0;
    while (park_count == parks && waited < 500) begin
      @(negedge clk);
      waited++;
    end
    repeat (5) @(negedge clk);
    check(park_count > parks && !have_res[id], "a miss in a set of busy ways parks");
    if (!injected) begin
      u_pipe.u_park.u_rf.mem_q[id] = flipped_row(u_pipe.u_park.u_rf.mem_q[id], 3, 2);
    end
    check(park_err_count == errs && reissue_count == reissues, "no error before the replay");
    cmpl_hold = 0;
    wait_result(id, 2000, ok);
    check(ok && results[id].line_addr == line && results[id].req_agent == 9,
          "the lookup issued again is served for its own line and requester");
    check(park_err_count == errs + 1 && park_err_last.hit == (8'(1) << ERR_DIR_CE)
          && park_err_last.line_addr == LINE_ADDR_W'(id) && park_err_last.agent == HOME_ID,
          $sformatf("one ERR_DIR_CE naming entry %0d, got %0d, line %h", id,
                    park_err_count - errs, park_err_last.line_addr));
    check(reissue_count == reissues + 1 && reissue_last == id, "the dropped lookup issued again");
    quiesce();
  endtask

  // Metadata table state rows, expected from the interface specification: a lookup that decides
  // from a state row failing its parity check treats the holders as unknown, broadcasts and logs
  // ERR_META with its line and requester on its own source, and no correction. Without injection
  // five adjacent bits of the row, across its data and check bits, are inverted in place.
  task automatic test_state_row_error(input bit injected);
    dir_result_t res;
    trk_id_t     id;
    line_addr_t  line;
    bit          ok;
    reset_all();
    line = line_in_set(26, 0);
    mem_meta[line] = meta_code(DIR_E, 16'h0010);
    ref_dir[line] = '{state: DIR_E, vec: 16'h0010};
    expect_unknown[line] = 1;
    if (injected) begin
      cfg.inject_dmeta = 1'b1;
      @(negedge clk);
      cfg.inject_dmeta = 1'b0;
      repeat (5) @(negedge clk);
      check(state_err_count == 0, "arming DMETA logs nothing");
      issue(REQ_READ_SHARED, 5, line, 1'b1, id);
    end else begin
      issue_read_first(REQ_READ_SHARED, 5, line, id);
      repeat (read_latency + 40) @(negedge clk);
      check(u_pipe.u_meta.have_q[id], "the read's metadata is in before the lookup");
      u_pipe.u_meta.u_meta_rf.mem_q[id] = flipped_row(u_pipe.u_meta.u_meta_rf.mem_q[id], 18, 5);
      release_lookup(id);
    end
    wait_result(id, 2000, ok);
    check(ok && results[id].holders_unknown && results[id].invwb_vec == '1,
          "a lookup on a failed state row sends InvWb to all");
    check(
        state_err_count == 1 && state_err_last.hit == (8'(1) << ERR_META)
          && state_err_last.line_addr == line && state_err_last.agent == 5,
        $sformatf(
        "one ERR_META of the state row naming the line and requester, saw %0d", state_err_count));
    check(meta_err_count == 1, $sformatf(
          "the failed row is one metadata error, saw %0d", meta_err_count));
    check(ce_count == 0 && wait_err_count == 0, "a failed state row logs nothing else");
    check(count_of(ar_count, line) == 1 && count_of(ar_meta_count, line) == 0,
          "the line is read once");
    quiesce();

    // One row only: the next miss decides from its metadata
    line = line_in_set(27, 0);
    mem_meta[line] = meta_code(DIR_E, 16'h0040);
    ref_dir[line] = '{state: DIR_E, vec: 16'h0040};
    lookup(REQ_READ_SHARED, 5, line, 1'b1, res);
    check(!res.holders_unknown && res.fwd && res.fwd_tgt == 6,
          "the miss after the failed row decides from memory");
    check(state_err_count == 1, "one state row error in all");
    quiesce();
  endtask

  // DMETA taken by the metadata of a lookup that then hits the directory cache has no effect
  task automatic test_state_row_hit();
    dir_result_t res;
    trk_id_t     id;
    line_addr_t  line;
    bit          ok;
    reset_all();
    line = line_in_set(28, 0);
    mem_meta[line] = meta_code(DIR_S, 16'h0006);
    ref_dir[line] = '{state: DIR_S, vec: 16'h0006};
    lookup(REQ_READ_SHARED, 3, line, 1'b1, res);
    quiesce();
    cfg.inject_dmeta = 1'b1;
    @(negedge clk);
    cfg.inject_dmeta = 1'b0;
    issue_read_first(REQ_READ_SHARED, 4, line, id);
    repeat (read_latency + 40) @(negedge clk);
    release_lookup(id);
    wait_result(id, 2000, ok);
    check(ok && results[id].hit && !results[id].holders_unknown,
          "a hit does not use the metadata that took the error");
    check(state_err_count == 0 && meta_err_count == 0, "the error is used up without effect");
    quiesce();
    line = line_in_set(29, 0);
    mem_meta[line] = meta_code(DIR_E, 16'h0100);
    ref_dir[line] = '{state: DIR_E, vec: 16'h0100};
    lookup(REQ_READ_SHARED, 2, line, 1'b1, res);
    check(!res.holders_unknown && res.fwd && res.fwd_tgt == 8, "no error is left armed");
    quiesce();
  endtask

  // Waiting-request rows, expected from the interface specification: a replay whose row fails
  // its check is not replayed, ERR_DIR_CE names its tracker entry with agent 31, and the tracker
  // issues the lookup again. The reissued lookup finds the metadata that has already arrived and
  // decides from it, so the line is read once.
  task automatic test_wait_replay_error(input bit injected);
    trk_id_t     id;
    line_addr_t  line;
    bit          ok;
    int unsigned waited;
    reset_all();
    read_latency = 60;
    line = line_in_set(33, 0);
    mem_meta[line] = meta_code(DIR_E, 16'h0200);
    ref_dir[line] = '{state: DIR_E, vec: 16'h0200};
    if (injected) begin
      cfg.inject_wait = 1'b1;
      @(negedge clk);
      cfg.inject_wait = 1'b0;
      repeat (5) @(negedge clk);
    end
    issue(REQ_READ_UNIQUE, 4, line, 1'b1, id);
    waited = 0;
    while (!u_pipe.u_meta.wait_q[id] && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    check(u_pipe.u_meta.wait_q[id] && !u_pipe.u_meta.have_q[id], "the miss waits for its metadata");
    if (!injected) begin
      u_pipe.u_meta.u_payload_rf.mem_q[id] =
          flipped_row(u_pipe.u_meta.u_payload_rf.mem_q[id], 41, 2);
    end
    check(wait_err_count == 0 && reissue_count == 0, "no error while the lookup waits");
    wait_result(id, 2000, ok);
    check(
        ok && results[id].line_addr == line && results[id].req_agent == 4
          && results[id].opcode == REQ_READ_UNIQUE,
        "the lookup issued again is served for its own request");
    check(ok && !results[id].holders_unknown && results[id].fwd && results[id].fwd_tgt == 9,
          "the lookup issued again decides from the metadata already in");
    check(
        wait_err_count == 1 && wait_err_last.hit == (8'(1) << ERR_DIR_CE)
          && wait_err_last.line_addr == LINE_ADDR_W'(id) && wait_err_last.agent == HOME_ID,
        $sformatf("one ERR_DIR_CE naming entry %0d, saw %0d", id, wait_err_count));
    check(reissue_count == 1 && reissue_last == id, "the failed replay is issued again once");
    check(ce_count == 0 && meta_err_count == 0 && state_err_count == 0,
          "a failed waiting request logs nothing else");
    quiesce();
    check(count_of(ar_count, line) == 1 && count_of(ar_meta_count, line) == 0,
          "the line is read once");
  endtask

  // A metadata-only read whose request row fails is not issued: the lookup goes back to the
  // tracker, waits again on its reissue and gets a metadata-only read from the new row
  task automatic test_wait_read_error();
    dir_result_t res;
    line_addr_t  line;
    reset_all();
    take_early = 1'b0;
    line = line_in_set(34, 0);
    mem_meta[line] = meta_code(DIR_E, 16'h0400);
    ref_dir[line] = '{state: DIR_E, vec: 16'h0400};
    cfg.inject_wait = 1'b1;
    @(negedge clk);
    cfg.inject_wait = 1'b0;
    repeat (5) @(negedge clk);
    lookup(REQ_READ_SHARED, 1, line, 1'b0, res);
    check(!res.holders_unknown && res.fwd && res.fwd_tgt == 10,
          "the lookup issued again decides from its metadata-only read");
    check(
        wait_err_count == 1 && wait_err_last.hit == (8'(1) << ERR_DIR_CE)
          && wait_err_last.line_addr == LINE_ADDR_W'(res.trk_id) && wait_err_last.agent == HOME_ID,
        "one ERR_DIR_CE naming the entry");
    check(reissue_count == 1 && reissue_last == res.trk_id, "the lookup is issued again once");
    quiesce();
    check(count_of(ar_meta_count, line) == 1 && count_of(ar_count, line) == 0,
          "the failed row's read is not issued, the reissued lookup's read is");

    // One row only
    line = line_in_set(35, 0);
    mem_meta[line] = meta_code(DIR_E, 16'h0800);
    ref_dir[line] = '{state: DIR_E, vec: 16'h0800};
    lookup(REQ_READ_SHARED, 1, line, 1'b0, res);
    check(res.fwd && res.fwd_tgt == 11 && wait_err_count == 1 && reissue_count == 1,
          "the next waiting lookup is served without error");
    quiesce();
  endtask

  // A park table drop and a failed metadata replay in one cycle both reach the tracker. A parked
  // lookup with a bad park row is woken by releasing the busy ways of its set, and a waiting
  // lookup with a bad request row replays when its metadata arrives. A first round measures the
  // gap between the two, and the later rounds release the ways that much later or earlier.
  longint unsigned drop_cycles[$];
  longint unsigned fail_cycles[$];

  always @(posedge clk) begin
    if (rst_n && u_pipe.park_reissue_valid) drop_cycles.push_back(cycle);
    if (rst_n && u_pipe.meta_replay_fail_d1) fail_cycles.push_back(cycle);
  end

  task automatic reissue_round(input int unsigned delay, output longint gap);
    trk_id_t     busy    [MD_WAYS];
    trk_id_t     parked;
    trk_id_t     waiting;
    bit          ok;
    int unsigned parks;
    int unsigned waited;
    reset_all();
    read_latency   = 40;
    park_err_count = 0;
    drop_cycles.delete();
    fail_cycles.delete();
    cmpl_hold = 1;
    for (int n = 0; n < MD_WAYS; n++) begin
      issue(REQ_READ_SHARED, n, line_in_set(6, 100 + n), 1'b1, busy[n]);
      wait_result(busy[n], 2000, ok);
    end
    parks = park_count;
    cfg.inject_park = 1'b1;
    @(negedge clk);
    cfg.inject_park = 1'b0;
    issue(REQ_READ_SHARED, 9, line_in_set(6, 200), 1'b1, parked);
    waited = 0;
    while (park_count == parks && waited < 500) begin
      @(negedge clk);
      waited++;
    end
    // Memory holds the waiting line shared, so it replays rather than confirm an install
    mem_meta[line_in_set(7, 200)] = meta_code(DIR_S, 16'h0030);
    ref_dir[line_in_set(7, 200)] = '{state: DIR_S, vec: 16'h0030};
    cfg.inject_wait = 1'b1;
    @(negedge clk);
    cfg.inject_wait = 1'b0;
    issue(REQ_READ_UNIQUE, 10, line_in_set(7, 200), 1'b1, waiting);
    repeat (delay) @(negedge clk);
    cmpl_hold = 0;
    wait_result(parked, 2000, ok);
    check(ok && results[parked].line_addr == line_in_set(6, 200), $sformatf(
          "delay %0d: the parked lookup is served", delay));
    wait_result(waiting, 2000, ok);
    check(ok && results[waiting].line_addr == line_in_set(7, 200), $sformatf(
          "delay %0d: the waiting lookup is served", delay));
    check(park_err_count == 1 && wait_err_count == 1 && reissue_count == 2, $sformatf(
          "delay %0d: %0d park and %0d waiting-request errors, %0d lookups issued again",
          delay,
          park_err_count,
          wait_err_count,
          reissue_count
          ));
    check(drop_cycles.size() == 1 && fail_cycles.size() == 1, $sformatf(
          "delay %0d: one park drop and one failed replay", delay));
    gap = (drop_cycles.size() == 1 && fail_cycles.size() == 1) ?
        longint'(fail_cycles[0]) - longint'(drop_cycles[0]) : -1000;
    quiesce();
  endtask

  task automatic test_reissue_same_cycle();
    longint      gap;
    longint      first;
    int unsigned together;
    int unsigned start;
    reissue_round(0, first);
    together = 0;
    start = (first > 3) ? 32'(first - 3) : 0;
    for (int unsigned delay = start; delay <= start + 6; delay++) begin
      reissue_round(delay, gap);
      if (gap == 0) together++;
    end
    check(together > 0, $sformatf("no round brought the two into one cycle (first gap %0d)", first
          ));
  endtask


  // ---------------------------------------------------------------------------------------------
  // Provisional installs
  // ---------------------------------------------------------------------------------------------

  task automatic wait_prov(input trk_id_t id, input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!was_prov[id] && !have_res[id] && waited < limit) begin
      @(negedge clk);
      waited++;
    end
  endtask

  // A fresh read installs at its first pass and commits when its I word arrives, without a
  // second pass. An I/O read does the same and installs nothing.
  task automatic test_prov_confirm();
    trk_id_t     id;
    line_addr_t  line;
    line_addr_t  io_line;
    dir_result_t res;
    bit          ok;
    int unsigned passes;
    int unsigned misses;
    reset_all();
    read_latency = 60;
    line = line_in_set(40, 0);
    passes = pass_count;
    misses = miss_count;
    issue(REQ_READ_SHARED, 3, line, 1'b1, id);
    wait_prov(id, 100);
    check(was_prov[id] && !have_res[id], "a fresh read installs provisionally and has not committed");
    check(u_pipe.u_busy.valid_q[id], "the provisional way is busy from its D3");
    wait_result(id, 500, ok);
    check(ok && confirmed[id] && replaced_count == 0, "the I word confirms the install");
    check(word_cycle[id] > prov_cycle[id], "the word arrived after the provisional D3");
    check(pass_count - passes == 1, $sformatf("a confirmed read takes one directory pass, saw %0d",
                                              pass_count - passes));
    check(miss_count - misses == 1, "a confirmed read counts one miss");
    check(count_of(ar_count, line) == 1 && count_of(ar_meta_count, line) == 0,
          "a confirmed read reads its line once");
    lookup(REQ_READ_UNIQUE, 5, line, 1'b1, res);
    check(res.hit && res.fwd && res.fwd_tgt == 3, "the confirmed entry hits as E(3)");
    quiesce();

    io_line = line_in_set(41, 0);
    issue(REQ_IO_READ, 16, io_line, 1'b1, id);
    wait_result(id, 500, ok);
    check(ok && was_prov[id] && confirmed[id] && results[id].next_state == DIR_I,
          "an I/O read of a fresh line is confirmed and leaves I");
    lookup(REQ_READ_SHARED, 6, io_line, 1'b1, res);
    check(!res.hit, "a confirmed I/O read installs nothing");
    quiesce();
    check(confirm_count == 3 && replaced_count == 0, $sformatf(
          "three confirmations and no replay, saw %0d and %0d", confirm_count, replaced_count));
  endtask

  // Any other word replays, takes its state from memory and never from the provisional entry,
  // and writes its decision into the provisional way
  task automatic test_prov_replay();
    trk_id_t     id;
    line_addr_t  line;
    dir_result_t res;
    bit          ok;
    reset_all();
    read_latency = 40;

    // Agent 1 holds A in M and memory says E(1). Agent 2's read installs E(2) provisionally,
    // and the replay must forward to agent 1.
    line = line_in_set(42, 0);
    mem_meta[line] = meta_code(DIR_E, 16'h0002);
    ref_dir[line] = '{state: DIR_E, vec: 16'h0002};
    issue(REQ_READ_SHARED, 2, line, 1'b1, id);
    wait_prov(id, 100);
    check(was_prov[id] && prov_res[id].next_state == DIR_E && prov_res[id].next_vec == 16'h0004,
          "agent 2 installs E(2) provisionally");
    wait_result(id, 500, ok);
    check(ok && !confirmed[id] && replaced_count == 1, "an E word replays");
    check(ok && !results[id].hit && results[id].prev_state == DIR_E
          && results[id].prev_vec == 16'h0002 && results[id].fwd && results[id].fwd_tgt == 1,
          "the replay takes E(1) from memory and forwards to agent 1");
    check(ok && results[id].way == prov_res[id].way, "the replay writes the provisional way");
    lookup(REQ_READ_SHARED, 3, line, 1'b1, res);
    check(res.hit && res.prev_state == DIR_S && res.prev_vec == 16'h0006,
          "the provisional way holds the replay's S{1, 2}");
    quiesce();

    // Memory holds S{2, 3}: the replay invalidates both
    line = line_in_set(43, 0);
    mem_meta[line] = meta_code(DIR_S, 16'h000c);
    ref_dir[line] = '{state: DIR_S, vec: 16'h000c};
    issue(REQ_READ_UNIQUE, 4, line, 1'b1, id);
    wait_result(id, 500, ok);
    check(ok && was_prov[id] && !confirmed[id] && results[id].inv_vec == 16'h000c
          && results[id].way == prov_res[id].way, "an S word replays into the provisional way");
    quiesce();

    // An I/O read of a line owned elsewhere forwards once at its replay
    line = line_in_set(44, 0);
    mem_meta[line] = meta_code(DIR_E, 16'h0020);
    ref_dir[line] = '{state: DIR_E, vec: 16'h0020};
    issue(REQ_IO_READ, 17, line, 1'b1, id);
    wait_result(id, 500, ok);
    check(ok && was_prov[id] && !confirmed[id] && results[id].fwd && results[id].fwd_tgt == 5,
          "an I/O read replays and forwards once to the owner");
    quiesce();
  endtask

  // A word that lands while the first pass is still in D1 to D3 counts for the confirmation
  task automatic test_prov_early_word();
    trk_id_t     id;
    line_addr_t  line;
    bit          ok;
    bit          all_ok;
    int unsigned in_window;
    int unsigned decided_early;
    longint      offset;
    reset_all();
    read_latency = 30;
    all_ok = 1;
    in_window = 0;
    decided_early = 0;
    for (int unsigned delay = 22; delay <= 36; delay++) begin
      line = line_in_set(45, delay);
      issue_read_first(REQ_READ_SHARED, 2, line, id);
      repeat (delay) @(negedge clk);
      release_lookup(id);
      wait_result(id, 500, ok);
      all_ok &= ok;
      offset = longint'(word_cycle[id]) - longint'(first_d0_cycle[id]);
      if (was_prov[id] && confirmed[id] && offset >= 0 && offset <= 3) in_window++;
      if (!was_prov[id] && offset < 0) decided_early++;
      quiesce();
    end
    check(all_ok, "every lookup commits whenever its word lands");
    check(in_window >= 3, $sformatf(
          "words landing in D0 to D3 of the first pass confirm it, %0d rounds", in_window));
    check(decided_early > 0, "a word in before the first pass decides it at once");
    check(replaced_count == 0, "no round replays");
  endtask

  // All eight ways busy: no provisional install, the lookup waits and its replay parks
  task automatic test_prov_all_busy();
    trk_id_t     busy[MD_WAYS];
    trk_id_t     id;
    bit          ok;
    int unsigned parks;
    int unsigned waited;
    reset_all();
    read_latency = 20;
    cmpl_hold = 1;
    for (int n = 0; n < MD_WAYS; n++) begin
      issue(REQ_READ_SHARED, n, line_in_set(46, n), 1'b1, busy[n]);
      wait_result(busy[n], 500, ok);
    end
    parks = park_count;
    issue(REQ_READ_SHARED, 9, line_in_set(46, 20), 1'b1, id);
    waited = 0;
    while (park_count == parks && waited < 300) begin
      @(negedge clk);
      waited++;
    end
    check(!was_prov[id] && !have_res[id] && park_count == parks + 1,
          "with every way busy the miss installs nothing and its replay parks");
    cmpl_hold = 0;
    wait_result(id, 500, ok);
    check(ok && !was_prov[id] && results[id].next_state == DIR_E, "the parked miss installs later");
    quiesce();
  endtask

  // A degraded set installs nothing provisionally, and a replay in a set degraded meanwhile
  // broadcasts although it hits its own way
  task automatic test_prov_degraded();
    trk_id_t     first;
    trk_id_t     second;
    trk_id_t     id;
    line_addr_t  line;
    bit          ok;
    reset_all();
    read_latency = 120;

    // The first install is provisional and its word will say E(3)
    line = line_in_set(47, 0);
    mem_meta[line] = meta_code(DIR_E, 16'h0008);
    ref_dir[line] = '{state: DIR_E, vec: 16'h0008};
    issue(REQ_READ_SHARED, 5, line, 1'b1, first);
    wait_prov(first, 100);
    check(was_prov[first], "the first line installs provisionally");

    // The second install's row drains with a double-bit error in its way
    cfg.inject_ue = 1'b1;
    @(negedge clk);
    cfg.inject_ue = 1'b0;
    issue(REQ_READ_SHARED, 6, line_in_set(47, 1), 1'b1, second);
    wait_prov(second, 100);
    repeat (10) @(negedge clk);

    // A third miss reads the bad row, so its holders are unknown and it is not provisional
    read_latency = 20;
    expect_unknown[line_in_set(47, 2)] = 1;
    issue(REQ_READ_SHARED, 7, line_in_set(47, 2), 1'b1, id);
    wait_result(id, 500, ok);
    check(ok && !was_prov[id] && results[id].holders_unknown,
          "a miss in a degraded set broadcasts and installs nothing provisionally");

    // The first line's replay hits its own way in the degraded set and still broadcasts
    expect_unknown[line] = 1;
    wait_result(first, 500, ok);
    check(ok && !confirmed[first] && results[first].holders_unknown && !results[first].hit,
          "the replay of a provisional way in a degraded set broadcasts");
    wait_result(second, 500, ok);
    check(ok, "the install whose way was lost still commits");
    quiesce();
  endtask

  // A writeback of the line in the cycle its word returns makes the word count as older, so
  // the install replays. A dropped read brings no word, and a metadata-only read decides.
  task automatic test_prov_stale_and_drop();
    trk_id_t     id;
    line_addr_t  line;
    bit          ok;
    int unsigned waited;
    reset_all();
    read_latency = 40;
    line = line_in_set(48, 0);
    issue(REQ_READ_SHARED, 4, line, 1'b1, id);
    wait_prov(id, 100);
    waited = 0;
    while (!(mem_dir_meta_valid && mem_dir_meta.trk_id == id) && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    kill_extra[id] = 1'b1;
    @(negedge clk);
    kill_extra[id] = 1'b0;
    wait_result(id, 500, ok);
    check(ok && was_prov[id] && !confirmed[id] && replaced_count == 1,
          "a writeback as the word returns replays the install");
    check(ok && results[id].prev_state == DIR_I && results[id].way == prov_res[id].way,
          "the replay decides from the word and writes the provisional way");
    quiesce();

    line = line_in_set(49, 0);
    mem_meta[line] = meta_code(DIR_S, 16'h0003);
    ref_dir[line] = '{state: DIR_S, vec: 16'h0003};
    issue(REQ_READ_SHARED, 4, line, 1'b1, id);
    wait_prov(id, 100);
    drop_q.push_back(id);
    wait_result(id, 500, ok);
    check(ok && was_prov[id] && !confirmed[id] && results[id].prev_state == DIR_S,
          "a dropped read replays on a metadata-only read");
    quiesce();
    check(count_of(ar_meta_count, line) == 1, "the dropped read is followed by one metadata-only read");
  endtask

  // An RRESP error or an uncorrectable word replays into the broadcast flow
  task automatic test_prov_bad_word();
    trk_id_t     id;
    line_addr_t  line;
    bit          ok;
    reset_all();
    read_latency = 30;
    line = line_in_set(50, 0);
    rresp_err_left[line] = 1;
    expect_unknown[line] = 1;
    issue(REQ_READ_UNIQUE, 2, line, 1'b1, id);
    wait_result(id, 500, ok);
    check(ok && was_prov[id] && !confirmed[id] && results[id].holders_unknown,
          "a read error replays and broadcasts");
    quiesce();

    line = line_in_set(51, 0);
    cfg.inject_meta = 1'b1;
    @(negedge clk);
    cfg.inject_meta = 1'b0;
    expect_unknown[line] = 1;
    issue(REQ_READ_SHARED, 2, line, 1'b1, id);
    wait_result(id, 500, ok);
    check(ok && was_prov[id] && !confirmed[id] && results[id].holders_unknown,
          "an uncorrectable word replays and broadcasts");
    check(meta_err_count == 2, $sformatf("both words log ERR_META, saw %0d", meta_err_count));
    quiesce();

    // A corrected word replays too, so that its correction is logged
    line = line_in_set(52, 0);
    mem_meta[line] = meta_code(DIR_I, '0) ^ 24'h000004;
    issue(REQ_READ_SHARED, 2, line, 1'b1, id);
    wait_result(id, 500, ok);
    check(ok && was_prov[id] && !confirmed[id] && results[id].prev_state == DIR_I
          && ce_count == 1, "a corrected I word replays and logs the correction");
    quiesce();
  endtask

  // The victim of a provisional install is written back at the first D3, and the provisional way
  // is never taken by another miss while it waits
  task automatic test_prov_victim_and_busy();
    trk_id_t     id;
    trk_id_t     others[MD_WAYS-1];
    line_addr_t  line;
    bit          ok;
    bit          all_ok;
    int unsigned writes;
    int unsigned clash;
    int unsigned installs;
    dir_result_t res;
    reset_all();
    fill_set(53, 0);
    read_latency = 100;
    writes = wb_writes_total();
    line = line_in_set(53, 100);
    issue(REQ_READ_SHARED, 12, line, 1'b1, id);
    wait_prov(id, 100);
    repeat (10) @(negedge clk);
    check(was_prov[id] && !have_res[id] && wb_writes_total() == writes + 1,
          "the dirty victim is written back before the install is confirmed");

    // Seven more misses of the set install while it waits, each in a way of its own
    for (int n = 0; n < MD_WAYS - 1; n++) begin
      issue(REQ_READ_SHARED, n, line_in_set(53, 200 + n), 1'b1, others[n]);
      wait_prov(others[n], 100);
    end
    check(!have_res[id], "the first install still waits");
    clash = 0;
    installs = 0;
    for (int n = 0; n < MD_WAYS - 1; n++) begin
      if (was_prov[others[n]]) installs++;
      if (was_prov[others[n]] && prov_res[others[n]].way == prov_res[id].way) clash++;
    end
    check(installs == MD_WAYS - 1 && clash == 0, $sformatf(
          "%0d provisional installs beside the waiting one, %0d on its way", installs, clash));
    all_ok = 1;
    wait_result(id, 500, ok);
    all_ok &= ok && confirmed[id];
    for (int n = 0; n < MD_WAYS - 1; n++) begin
      wait_result(others[n], 500, ok);
      all_ok &= ok;
    end
    check(all_ok, "all eight installs are confirmed");
    lookup(REQ_READ_SHARED, 13, line, 1'b1, res);
    check(res.hit && res.prev_state == DIR_E && res.prev_vec == 16'h1000,
          "the first entry survived the other misses");
    quiesce();
  endtask

  // A provisional lookup whose replay row fails is issued again by the tracker, and the reissued
  // lookup treats the provisional way as a miss
  task automatic test_prov_reissue();
    trk_id_t     id;
    line_addr_t  line;
    bit          ok;
    reset_all();
    read_latency = 40;
    line = line_in_set(54, 0);
    mem_meta[line] = meta_code(DIR_E, 16'h0008);
    ref_dir[line] = '{state: DIR_E, vec: 16'h0008};
    cfg.inject_wait = 1'b1;
    @(negedge clk);
    cfg.inject_wait = 1'b0;
    repeat (3) @(negedge clk);
    issue(REQ_READ_UNIQUE, 4, line, 1'b1, id);
    wait_result(id, 500, ok);
    check(ok && was_prov[id] && !confirmed[id] && reissue_count == 1 && wait_err_count == 1,
          "the failed replay row sends the provisional lookup back to the tracker");
    check(ok && !results[id].hit && results[id].fwd && results[id].fwd_tgt == 3
          && results[id].way == prov_res[id].way,
          "the reissued lookup takes E(3) from memory into the provisional way");
    quiesce();
    check(count_of(ar_count, line) == 1 && count_of(ar_meta_count, line) == 0,
          "the line is read once");

    // An I word does not confirm an install whose request row took an injected error, so the
    // error is still found on the replay
    line = line_in_set(55, 0);
    cfg.inject_wait = 1'b1;
    @(negedge clk);
    cfg.inject_wait = 1'b0;
    repeat (3) @(negedge clk);
    issue(REQ_READ_SHARED, 6, line, 1'b1, id);
    wait_result(id, 500, ok);
    check(ok && was_prov[id] && !confirmed[id] && reissue_count == 2 && wait_err_count == 2,
          "an injected request row error is found on a fresh line too");
    check(ok && results[id].prev_state == DIR_I && results[id].way == prov_res[id].way,
          "the reissued lookup installs from the I word into the provisional way");
    quiesce();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Broadcasts that take no way
  // ---------------------------------------------------------------------------------------------

  // A requester that holds nothing: agent 3, or the first I/O agent for an I/O read
  task automatic issue_no_way(input req_opcode_e op, input line_addr_t line, output trk_id_t id);
    if (op == REQ_IO_READ) issue(op, IO_AGENT_BASE, line, 1'b1, id);
    else issue(op, 3, line, 1'b0, id);
  endtask

  // Memory holds E(5) for the line, and its holders become unknown through the holders-unknown
  // table (source 0: agent 5's dirty Victim wrote I, and the write and its retry failed), an
  // uncorrectable word that would read I (1), or a read error whose RUSER reads I (2)
  task automatic make_unknown(input int unsigned source, input line_addr_t line);
    trk_id_t id;
    bit ok;
    mem_meta[line] = meta_code(DIR_E, 16'h0020);
    ref_dir[line] = '{state: DIR_E, vec: 16'h0020};
    case (source)
      0: begin
        issue(REQ_VICTIM_DIRTY, 5, line, 1'b0, id);
        wait_result(id, 2000, ok);
        check(ok && results[id].mem_write && results[id].next_state == DIR_I, $sformatf(
              "line %h: the owner's dirty Victim writes the line and leaves it in I", line));
        bresp_err_left[line] = 2;
        wr_q.push_back('{trk_id: id, line_addr: line, be: '1, meta_valid: 1'b0, meta_only: 1'b0,
                       meta: '0});
        while (wr_q.size() != 0 || u_mem.u_pwt.pend_cnt_q != 0) @(negedge clk);
        quiesce();
        check(meta_err_count == 1 && mem_meta_of(line) == meta_code(DIR_E, 16'h0020), $sformatf(
              "line %h: the Victim's write failed twice and memory kept E(5)", line));
      end
      1: mem_meta[line] = meta_code(DIR_E, 16'h0020) ^ 24'h020020;
      default: begin
        rresp_err_left[line]  = 1;
        rresp_err_ruser[line] = meta_code(DIR_I, '0);
      end
    endcase
    expect_unknown[line] = 1;
  endtask

  // The broadcast leaves the line in I, so it writes I, and the next miss decides from that I
  // instead of finding agent 5 or the bad word again
  task automatic unknown_no_way_round(input req_opcode_e op, input int unsigned source);
    line_addr_t  line;
    trk_id_t     id;
    bit          ok;
    int unsigned writes;
    dir_result_t res;
    reset_all();
    line = line_in_set(52 + source, 0);
    make_unknown(source, line);
    writes = count_of(aw_meta_count, line);

    issue_no_way(op, line, id);
    wait_result(id, 2000, ok);
    check(ok && results[id].holders_unknown && results[id].invwb_vec == '1
          && results[id].next_state == DIR_I, $sformatf(
          "%s, source %0d: the request broadcasts and leaves the line in I", op.name(), source));
    quiesce();
    check(count_of(aw_meta_count, line) == writes + 1 && mem_meta_of(line) == meta_code(DIR_I, '0),
          $sformatf("%s, source %0d: one metadata-only write of I, saw %0d", op.name(), source,
                    count_of(aw_meta_count, line) - writes));
    check(wb_meta_mismatch == 0, $sformatf("%s, source %0d: written-back words match", op.name(),
                                           source));

    lookup(REQ_READ_SHARED, 9, line, 1'b1, res);
    check(!res.holders_unknown && res.prev_state == DIR_I && !res.fwd, $sformatf(
          "%s, source %0d: the next miss decides from I", op.name(), source));
    quiesce();
  endtask

  task automatic test_unknown_no_way();
    req_opcode_e ops[3] = '{REQ_IO_READ, REQ_VICTIM_CLEAN, REQ_UPGRADE};
    for (int unsigned source = 0; source < 3; source++) begin
      foreach (ops[k]) unknown_no_way_round(ops[k], source);
    end
  endtask

  // After the overflow every miss broadcasts, and one that takes no way still writes I
  task automatic test_unknown_no_way_overflow();
    req_opcode_e ops[3] = '{REQ_IO_READ, REQ_VICTIM_CLEAN, REQ_UPGRADE};
    dir_result_t res;
    line_addr_t  line;
    trk_id_t     id;
    bit          ok;
    reset_all();
    fill_set(13, 0);
    for (int n = 0; n < 32; n++) bresp_err_left[line_in_set(13, n)] = 2;
    for (int n = 8; n < 17; n++) begin
      lookup(REQ_READ_SHARED, n % 16, line_in_set(13, n), 1'b1, res);
      quiesce();
    end
    check(meta_err_count == 10, $sformatf("the table overflowed, %0d errors", meta_err_count));

    foreach (ops[k]) begin
      line = line_in_set(56 + k, 0);
      mem_meta[line] = meta_code(DIR_E, 16'h0020);
      ref_dir[line] = '{state: DIR_E, vec: 16'h0020};
      expect_unknown[line] = 1;
      issue_no_way(ops[k], line, id);
      wait_result(id, 2000, ok);
      check(ok && results[id].holders_unknown && results[id].next_state == DIR_I, $sformatf(
            "%s after the overflow: the request broadcasts and leaves the line in I",
            ops[k].name()));
      quiesce();
      check(count_of(aw_meta_count, line) == 1 && mem_meta_of(line) == meta_code(DIR_I, '0),
            $sformatf("%s after the overflow: one metadata-only write of I, saw %0d",
                      ops[k].name(), count_of(aw_meta_count, line)));
    end
  endtask

  // A degraded set broadcasts on every miss until reset, so its broadcasts write no I
  task automatic test_unknown_no_way_degraded();
    req_opcode_e ops[3] = '{REQ_IO_READ, REQ_VICTIM_CLEAN, REQ_UPGRADE};
    dir_result_t res;
    line_addr_t  line;
    trk_id_t     id;
    bit          ok;
    reset_all();

    // The install's row drains with a double-bit error in its way
    cfg.inject_ue = 1'b1;
    @(negedge clk);
    cfg.inject_ue = 1'b0;
    lookup(REQ_READ_SHARED, 6, line_in_set(58, 0), 1'b1, res);
    quiesce();

    foreach (ops[k]) begin
      line = line_in_set(58, k + 1);
      mem_meta[line] = meta_code(DIR_E, 16'h0020);
      ref_dir[line] = '{state: DIR_E, vec: 16'h0020};
      expect_unknown[line] = 1;
      issue_no_way(ops[k], line, id);
      wait_result(id, 2000, ok);
      check(ok && results[id].holders_unknown && results[id].next_state == DIR_I, $sformatf(
            "%s in a degraded set: the request broadcasts and leaves the line in I",
            ops[k].name()));
      quiesce();
      check(count_of(aw_meta_count, line) == 0 && mem_meta_of(line) == meta_code(DIR_E, 16'h0020),
            $sformatf("%s in a degraded set: no write of I, saw %0d", ops[k].name(),
                      count_of(aw_meta_count, line)));
      expect_unknown[line] = 1;
      lookup(REQ_READ_SHARED, 9, line, 1'b1, res);
      check(res.holders_unknown, $sformatf("%s in a degraded set: the next miss broadcasts too",
                                           ops[k].name()));
      quiesce();
    end
  endtask

  // An I/O read that takes a victim's state from the writeback queue just before the victim's
  // write fails for the second time commits after the line entered the holders-unknown table. It
  // records nothing, so the line must stay in the table and the next miss broadcast. A round
  // with no read finds the victim and the cycle of its failure, measured from the eviction.
  task automatic unknown_race_round(input int delay, inout line_addr_t victim,
                                    output longint fail_at, output bit raced);
    trk_id_t         evict_id;
    trk_id_t         read_id;
    dir_result_t     read_res;
    dir_result_t     res;
    longint unsigned start;
    longint unsigned read_at;
    bit              ok;
    reset_all();
    fill_set(16, 0);
    for (int n = 0; n < 9; n++) bresp_err_left[line_in_set(16, n)] = 2;
    start = cycle;
    issue(REQ_READ_SHARED, 9, line_in_set(16, 8), 1'b1, evict_id);
    read_at = 0;
    ok = 0;
    if (delay >= 0) begin
      repeat (delay) @(negedge clk);
      unknown_either[victim] = 1;
      issue(REQ_IO_READ, IO_AGENT_BASE, victim, 1'b1, read_id);
      wait_result(read_id, 2000, ok);
      check(ok, $sformatf("delay %0d: the I/O read commits", delay));
      read_res = results[read_id];
      read_at  = res_cycle[read_id];
    end
    quiesce();
    if (delay < 0) begin
      foreach (aw_meta_count[line]) victim = line;
    end
    fail_at = -1;
    foreach (meta_err_lines[i]) begin
      if (meta_err_lines[i] == victim) fail_at = longint'(meta_err_cycles[i] - start);
    end
    raced = 0;
    if (ok) begin
      raced = !read_res.holders_unknown && (read_res.prev_state == DIR_E) && (fail_at >= 0)
          && (read_at >= start + longint'(fail_at));
      if (!read_res.holders_unknown) expect_unknown[victim] = 1;
      lookup(REQ_READ_SHARED, 10, victim, 1'b1, res);
      check(res.holders_unknown == !read_res.holders_unknown, $sformatf(
            "delay %0d: the miss after the I/O read broadcasts only when the read did not",
            delay));
      quiesce();
    end
  endtask

  task automatic test_unknown_clear_race();
    line_addr_t victim;
    longint     fail_at;
    longint     unused_at;
    bit         raced;
    int         rounds_raced;
    victim = '0;
    unknown_race_round(-1, victim, fail_at, raced);
    check(fail_at > 12, $sformatf("the victim's second failure came %0d cycles after the eviction",
                                  fail_at));
    rounds_raced = 0;
    for (longint delay = fail_at - 12; delay <= fail_at + 2; delay++) begin
      if (delay < 0) continue;
      unknown_race_round(int'(delay), victim, unused_at, raced);
      rounds_raced += int'(raced);
    end
    check(rounds_raced > 0, "no I/O read took the victim's state and committed after its failure");
  endtask

  initial begin
    rst_n = 1'b0;
    test_init();
    test_miss_install_hit();
    test_no_spec_read();
    test_streaming();
    test_writeback_queue();
    test_early_meta();
    test_retry_and_unknown();
    test_overflow();
    test_data_write_meta();
    test_data_write_retry();
    test_meta_errors();
    test_inject_meta();
    test_meta_same_cycle();
    test_commit_before_own_read();
    test_park_error(1'b1);
    test_park_error(1'b0);
    test_state_row_error(1'b1);
    test_state_row_error(1'b0);
    test_state_row_hit();
    test_wait_replay_error(1'b1);
    test_wait_replay_error(1'b0);
    test_wait_read_error();
    test_reissue_same_cycle();
    test_prov_confirm();
    test_prov_replay();
    test_prov_early_word();
    test_prov_all_busy();
    test_prov_degraded();
    test_prov_stale_and_drop();
    test_prov_bad_word();
    test_prov_victim_and_busy();
    test_prov_reissue();
    test_unknown_no_way();
    test_unknown_no_way_overflow();
    test_unknown_no_way_degraded();
    test_unknown_clear_race();
    $display("md: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #50ms;
    $display("md: %0d passed, %0d failed (timeout)", passed, failed + 1);
    $finish;
  end

endmodule
