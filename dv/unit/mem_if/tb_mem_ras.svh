// Check bits of the write queue's byte enables (SF instance), and of the MD committed state and
// pending-write metadata (a second, MD instance with a plain AXI memory)

// ---------------------------------------------------------------------------------------------
// Write-queue byte enables
// ---------------------------------------------------------------------------------------------

err_evt_t wq_logs        [$];
int       sf_commit_logs;
int       sf_pwt_logs;

always @(posedge clk) begin
  if (mem_wq_ras_err.hit != '0) begin
    wq_logs.push_back(mem_wq_ras_err);
  end
  if (mem_commit_ras_err.hit != '0) begin
    sf_commit_logs++;
  end
  if (mem_pwt_ras_err.hit != '0) begin
    sf_pwt_logs++;
  end
end

task automatic pulse_inject_wq_be();
  @(posedge clk);
  inject_wq_be <= 1'b1;
  @(posedge clk);
  inject_wq_be <= 1'b0;
endtask

// The write reaches memory with every byte it enables poisoned
function automatic void expect_poisoned(line_addr_t line, line_be_t be);
  for (int b = 0; b < 2; b++) begin
    ref_poison[{line, 1'(b)}] = ref_peek_poison(line, 1'(b)) | be[BE_W*b+:BE_W];
  end
endfunction

function automatic void check_one_wq_log(trk_id_t slot, string what);
  check(wq_logs.size() == 1, $sformatf("%s: %0d byte-enable logs, expected 1", what, wq_logs.size()
        ));
  if (wq_logs.size() > 0) begin
    check(
        wq_logs[0].hit == (NUM_ERR_CLS'(1) << ERR_BUF_PAR) &&
              wq_logs[0].line_addr == LINE_ADDR_W'({slot, 1'b0}) && wq_logs[0].agent == 5'd31,
        $sformatf(
        "%s: ERR_BUF_PAR with slot %0d beat 0 and agent 31, got hit %b line %h agent %0d",
        what,
        slot,
        wq_logs[0].hit,
        wq_logs[0].line_addr,
        wq_logs[0].agent
        ));
  end
  wq_logs.delete();
endfunction

// Write-queue row of a queued write, found by its slot
function automatic int wq_row_of(trk_id_t slot);
  for (int w = 0; w < MEM_WQ_ENTRIES; w++) begin
    if (u_mem_if.u_pwt.wq_busy_q[w] && u_mem_if.u_pwt.wq_slot_q[w] == slot) begin
      return w;
    end
  end
  return -1;
endfunction

task automatic test_wq_be_check();
  trk_id_t    w    [3];
  line_addr_t line;
  line_be_t   be;
  int         row;

  wait_idle("wq be start");
  wq_logs.delete();

  // Injection taken by a new entry: byte 0 enabled in the first copy, not in the second
  line = test_line(950);
  be   = 64'h00ff_0000_0000_ff01;
  pulse_inject_wq_be();
  get_trk(w[0]);
  issue_write(w[0], line, be, 0);
  wait_idle("wq be take");
  expect_poisoned(line, be);
  check_memory("wq be take");
  check_one_wq_log(w[0], "wq be take");

  // The injection is used up
  line = test_line(951);
  get_trk(w[0]);
  issue_write(w[0], line, '1, 0);
  wait_idle("wq be after take");
  check_memory("wq be after take");
  check(wq_logs.size() == 0, "wq be after take: no log");
  wq_logs.delete();

  // A merge without byte 0 leaves the injection armed, and the next merge with byte 0 takes it
  line = test_line(952);
  block_aw();
  get_trk(w[0]);
  issue_write(w[0], line, 64'hffff_0000_0000_ff00, 0);
  wait_held(w[0], "wq be merge");
  pulse_inject_wq_be();
  get_trk(w[1]);
  issue_write(w[1], line, 64'h0000_00ff_0000_0000, 0);
  wait_held(w[1], "wq be merge");
  get_trk(w[2]);
  issue_write(w[2], line, 64'h0000_0000_0000_0001, 0);
  wait_held(w[2], "wq be merge");
  wait_cycles(20);
  u_slave.freeze_aw = 0;
  wait_idle("wq be merge");
  expect_poisoned(line, 64'hffff_00ff_0000_ff01);
  check_memory("wq be merge");
  check_one_wq_log(w[0], "wq be merge");

  // A later merge that enables byte 0 writes the bit in both copies, so the write goes clean
  line = test_line(953);
  block_aw();
  pulse_inject_wq_be();
  get_trk(w[0]);
  issue_write(w[0], line, 64'h0000_0000_00ff_00ff, 0);
  wait_held(w[0], "wq be rewritten");
  get_trk(w[1]);
  issue_write(w[1], line, 64'h0000_0000_0000_000f, 0);
  wait_held(w[1], "wq be rewritten");
  wait_cycles(20);
  u_slave.freeze_aw = 0;
  wait_idle("wq be rewritten");
  check_memory("wq be rewritten");
  check(wq_logs.size() == 0, "wq be rewritten: no log");
  wq_logs.delete();

  // A copy that differs only in the second beat's half poisons both beats
  line = test_line(954);
  be   = 64'h0f0f_0000_0000_f0f0;
  block_aw();
  get_trk(w[0]);
  issue_write(w[0], line, be, 0);
  wait_held(w[0], "wq be upper half");
  wait_cycles(4);
  row = wq_row_of(w[0]);
  check(row >= 0, "wq be upper half: write queued");
  if (row >= 0) begin
    u_mem_if.u_pwt.u_be_copy_rf.mem_q[row][BE_W+3] ^= 1'b1;
  end
  u_slave.freeze_aw = 0;
  wait_idle("wq be upper half");
  expect_poisoned(line, be);
  check_memory("wq be upper half");
  check_one_wq_log(w[0], "wq be upper half");

  // A flipped bit in the first copy is written with the enables as stored
  line = test_line(955);
  be   = 64'h0000_ffff_0000_ff00;
  block_aw();
  get_trk(w[0]);
  issue_write(w[0], line, be, 0);
  wait_held(w[0], "wq be first copy");
  wait_cycles(4);
  row = wq_row_of(w[0]);
  check(row >= 0, "wq be first copy: write queued");
  if (row >= 0) begin
    u_mem_if.u_pwt.u_be_rf.mem_q[row][2] = 1'b1;
  end
  u_slave.freeze_aw = 0;
  wait_idle("wq be first copy");
  begin
    beat_key_t  key;
    beat_data_t data;
    key = {line, 1'b0};
    data = ref_peek_data(line, 1'b0);
    data[8*2+:8] = slot_data[w[0]][0][8*2+:8];
    ref_data[key] = data;
  end
  expect_poisoned(line, be | 64'h4);
  check_memory("wq be first copy");
  check_one_wq_log(w[0], "wq be first copy");

  check(sf_commit_logs == 0, "SF logs no committed-state error");
  check_counts("wq be");
endtask

// ---------------------------------------------------------------------------------------------
// MD committed state
// ---------------------------------------------------------------------------------------------

// Metadata code of the interface specification: data bit j at the j-th codeword position from 3
// that is not a power of two, check bit i the parity of the data bits whose position has bit i
// set, and the top bit making the parity of the whole word even
function automatic logic [META_W-1:0] md_code(dir_state_e state, agent_vec_t vec);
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

logic                           md_wr_valid = 1'b0;
mem_wr_req_t                    md_wr;
logic                           md_wr_ready;
logic                           md_res_valid = 1'b0;
dir_result_t                    md_res;
logic                           md_inject = 1'b0;
logic                           md_pwt_inject = 1'b0;
logic                           md_awready = 1'b1;
bit                             md_aw_random = 1'b0;
err_evt_t                       md_commit_err;
err_evt_t                       md_pwt_err;
err_evt_t                       md_wq_err;
logic                           md_awvalid;
logic        [    AXI_ID_W-1:0] md_awid;
logic        [  AXI_ADDR_W-1:0] md_awaddr;
logic        [AXI_AWUSER_W-1:0] md_awuser;
logic                           md_wvalid;
logic                           md_wlast;
logic                           md_bvalid;
logic                           md_bready;
logic        [    AXI_ID_W-1:0] md_bid;
logic        [    AXI_ID_W-1:0] md_aw_ids            [$];
int                             md_w_done;
line_addr_t                     md_aw_lines          [$];
logic        [ AXI_WUSER_W-1:0] md_wuser;
logic        [      META_W-1:0] md_aw_users          [$];
err_evt_t                       md_logs              [$];
err_evt_t                       md_pwt_logs          [$];

wf_mem_if #(
    .VARIANT(VAR_MD)
) u_mem_md (
    .clk                  (clk),
    .rst_n                (rst_n),
    .trk_mem_rd_valid     (1'b0),
    .trk_mem_rd           ('0),
    .mem_trk_rd_ready     (),
    .trk_mem_drop_valid   (1'b0),
    .trk_mem_drop_id      ('0),
    .trk_mem_wr_valid     (md_wr_valid),
    .trk_mem_wr           (md_wr),
    .mem_trk_wr_ready     (md_wr_ready),
    .mem_trk_rdata_valid  (),
    .mem_trk_rdata        (),
    .mem_trk_rd_done_valid(),
    .mem_trk_rd_done_id   (),
    .mem_trk_wr_held_valid(),
    .mem_trk_wr_held_id   (),
    .mem_trk_wr_free_valid(),
    .mem_trk_wr_free_id   (),
    .mem_dir_meta_valid   (),
    .mem_dir_meta         (),
    .dir_mem_rd_valid     (1'b0),
    .dir_mem_rd           ('0),
    .mem_dir_rd_ready     (),
    .dir_res_valid        (md_res_valid),
    .dir_res              (md_res),
    .wb_mem_wr_valid      (1'b0),
    .wb_mem_wr            ('0),
    .wb_mem_wr_idx        ('0),
    .mem_wb_wr_ready      (),
    .mem_wb_done_valid    (),
    .mem_wb_done          (),
    .mem_wb_merged_valid  (),
    .mem_wb_merged_idx    (),
    .evc_mem_hold_valid   (1'b0),
    .evc_mem_hold_line    ('0),
    .evc_mem_cancel_valid (1'b0),
    .evc_mem_cancel_line  ('0),
    .evc_mem_wr_valid     (1'b0),
    .evc_mem_wr           ('0),
    .mem_evc_wr_ready     (),
    .mem_buf_wr_valid     (),
    .mem_buf_wr           (),
    .buf_mem_wr_ready     (1'b1),
    .mem_buf_rd_valid     (),
    .mem_buf_rd           (),
    .buf_mem_rd_ready     (1'b1),
    .buf_mem_rdata        ('0),
    .home_axi_arvalid     (),
    .axi_home_arready     (1'b1),
    .home_axi_arid        (),
    .home_axi_araddr      (),
    .home_axi_arlen       (),
    .home_axi_arsize      (),
    .home_axi_arburst     (),
    .home_axi_arcache     (),
    .home_axi_arprot      (),
    .axi_home_rvalid      (1'b0),
    .home_axi_rready      (),
    .axi_home_rid         ('0),
    .axi_home_rdata       ('0),
    .axi_home_rresp       ('0),
    .axi_home_rlast       (1'b0),
    .axi_home_ruser       ('0),
    .home_axi_awvalid     (md_awvalid),
    .axi_home_awready     (md_awready),
    .home_axi_awid        (md_awid),
    .home_axi_awaddr      (md_awaddr),
    .home_axi_awlen       (),
    .home_axi_awsize      (),
    .home_axi_awburst     (),
    .home_axi_awcache     (),
    .home_axi_awprot      (),
    .home_axi_awuser      (md_awuser),
    .home_axi_wvalid      (md_wvalid),
    .axi_home_wready      (1'b1),
    .home_axi_wdata       (),
    .home_axi_wstrb       (),
    .home_axi_wlast       (md_wlast),
    .home_axi_wuser       (md_wuser),
    .axi_home_bvalid      (md_bvalid),
    .home_axi_bready      (md_bready),
    .axi_home_bid         (md_bid),
    .axi_home_bresp       (AXI_RESP_OKAY),
    .inject_wq_be         (1'b0),
    .inject_commit        (md_inject),
    .inject_pwt_meta      (md_pwt_inject),
    .mem_wq_ras_err       (md_wq_err),
    .mem_commit_ras_err   (md_commit_err),
    .mem_pwt_ras_err      (md_pwt_err),
    .mem_ras_err          (),
    .mem_wr_ras_err       (),
    .mem_perf             ()
);

// AXI memory that takes every AW and W beat and answers each write, in order, once both its AW
// and its last beat are in
always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    md_bvalid <= 1'b0;
    md_w_done = 0;
    md_aw_ids.delete();
  end else begin
    if (md_awvalid && md_awready) begin
      md_aw_ids.push_back(md_awid);
      md_aw_lines.push_back(md_awaddr[AXI_ADDR_W-1:LINE_OFS_W]);
      md_aw_users.push_back(md_awuser);
    end
    if (md_wvalid && md_wlast) begin
      md_w_done++;
    end
    if (md_bvalid && md_bready) begin
      md_bvalid <= 1'b0;
    end
    if ((!md_bvalid || md_bready) && md_w_done > 0 && md_aw_ids.size() > 0) begin
      md_bvalid <= 1'b1;
      md_bid    <= md_aw_ids.pop_front();
      md_w_done--;
    end
    if (md_commit_err.hit != '0) begin
      md_logs.push_back(md_commit_err);
    end
    if (md_pwt_err.hit != '0) begin
      md_pwt_logs.push_back(md_pwt_err);
    end
    check(md_wq_err.hit == '0, "MD instance: no byte-enable log");
  end
end

task automatic md_commit(trk_id_t t, dir_state_e state, agent_vec_t vec);
  @(posedge clk);
  md_res_valid      <= 1'b1;
  md_res            <= '0;
  md_res.trk_id     <= t;
  md_res.next_state <= state;
  md_res.next_vec   <= vec;
  @(posedge clk);
  md_res_valid <= 1'b0;
endtask

task automatic md_write(trk_id_t t, line_addr_t line);
  @(posedge clk);
  md_wr_valid <= 1'b1;
  md_wr <= '{trk_id: t, line_addr: line, be: '1, meta_valid: 1'b0, meta_only: 1'b0, meta: '0};
  @(posedge clk);
  while (!md_wr_ready) @(posedge clk);
  md_wr_valid <= 1'b0;
endtask

task automatic md_pulse_inject();
  @(posedge clk);
  md_inject <= 1'b1;
  @(posedge clk);
  md_inject <= 1'b0;
endtask

// One log of class want_cls with the line and agent 31, or none when want_cls is negative
function automatic void md_check_logs(ref err_evt_t logs[$], input line_addr_t line, int want_cls,
                                      string what);
  if (want_cls < 0) begin
    check(logs.size() == 0, $sformatf("%s: no log", what));
  end else begin
    check(logs.size() == 1, $sformatf("%s: %0d logs, expected 1", what, logs.size()));
    if (logs.size() > 0) begin
      check(
          logs[0].hit == (NUM_ERR_CLS'(1) << want_cls) && logs[0].line_addr == line &&
                logs[0].agent == 5'd31,
          $sformatf(
          "%s: class %0d with the line and agent 31, got hit %b line %h agent %0d",
          what,
          want_cls,
          logs[0].hit,
          logs[0].line_addr,
          logs[0].agent
          ));
    end
  end
  logs.delete();
endfunction

// One write of state and vector through entry t, and the AWUSER and logs it must give: want_cls
// from the committed state's check, want_pwt_cls from the pending-write table's
task automatic md_expect(trk_id_t t, line_addr_t line, logic [META_W-1:0] want_user, int want_cls,
                         string what, int want_pwt_cls = -1);
  int waited;
  md_aw_lines.delete();
  md_aw_users.delete();
  md_logs.delete();
  md_pwt_logs.delete();
  md_write(t, line);
  waited = 0;
  while (md_aw_users.size() == 0 && waited < 200) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(10);
  check(md_aw_users.size() == 1 && md_aw_lines[0] == line, $sformatf("%s: one AW for the line", what
        ));
  if (md_aw_users.size() > 0) begin
    check(md_aw_users[0] == want_user, $sformatf(
          "%s: AWUSER %h, expected %h", what, md_aw_users[0], want_user));
  end
  md_check_logs(md_logs, line, want_cls, $sformatf("%s, committed state", what));
  md_check_logs(md_pwt_logs, line, want_pwt_cls, $sformatf("%s, pending write", what));
endtask

task automatic test_md_commit_check();
  logic [META_W-1:0] code;
  int                single_bits[3] = '{7, 20, META_W - 1};

  // Clean state
  md_commit(3, DIR_S, 16'h0005);
  md_expect(3, test_line(1200), md_code(DIR_S, 16'h0005), -1, "commit clean");

  // Injection: the word goes out with data bits 0 and 1 inverted, an uncorrectable error
  md_pulse_inject();
  md_commit(4, DIR_E, 16'h0100);
  md_expect(4, test_line(1201), md_code(DIR_E, 16'h0100) ^ META_W'(3), ERR_META, "commit inject");

  // Used up by that commit
  md_commit(5, DIR_S, 16'h00f0);
  md_expect(5, test_line(1202), md_code(DIR_S, 16'h00f0), -1, "commit after inject");

  // Armed until the next commit, however late, and taken by it rather than by a write
  md_pulse_inject();
  wait_cycles(30);
  md_expect(5, test_line(1203), md_code(DIR_S, 16'h00f0), -1, "commit inject armed, no commit");
  md_commit(6, DIR_I, 16'h0000);
  md_expect(6, test_line(1204), md_code(DIR_I, 16'h0000) ^ META_W'(3), ERR_META,
            "commit inject late");

  // Single-bit errors in a data bit, a check bit and the parity bit are corrected, and the word
  // goes out correctly coded
  code = md_code(DIR_S, 16'h8001);
  foreach (single_bits[i]) begin
    md_commit(7, DIR_S, 16'h8001);
    wait_cycles(2);
    u_mem_md.g_commit_meta.u_commit_rf.mem_q[7][single_bits[i]] ^= 1'b1;
    md_expect(7, test_line(1210 + i), code, ERR_DIR_CE, $sformatf(
              "commit single bit %0d", single_bits[i]));
  end

  // Two bits in the check field: uncorrectable, sent as stored
  md_commit(8, DIR_E, 16'h0040);
  wait_cycles(2);
  code = md_code(DIR_E, 16'h0040);
  u_mem_md.g_commit_meta.u_commit_rf.mem_q[8][18] ^= 1'b1;
  u_mem_md.g_commit_meta.u_commit_rf.mem_q[8][21] ^= 1'b1;
  md_expect(8, test_line(1240), code ^ (META_W'(1) << 18) ^ (META_W'(1) << 21), ERR_META,
            "commit double check bits");
endtask

// ---------------------------------------------------------------------------------------------
// MD pending-write metadata
// ---------------------------------------------------------------------------------------------

always @(posedge clk) begin
  if (md_aw_random) begin
    md_awready <= ($urandom_range(99) < 40);
  end
  check(sf_pwt_logs == 0 && (!awvalid || awuser == '0),
        "SF instance: no pending-write metadata and no log");
end

task automatic md_pulse_pwt_inject();
  @(posedge clk);
  md_pwt_inject <= 1'b1;
  @(posedge clk);
  md_pwt_inject <= 1'b0;
endtask

task automatic md_wait_aws(int n, string what);
  int waited;
  waited = 0;
  while (md_aw_users.size() < n && waited < 500) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(10);
  check(md_aw_users.size() == n, $sformatf("%s: %0d AWs, expected %0d", what, md_aw_users.size(), n
        ));
endtask

// Pending-write table entry of a queued write, found by its line
function automatic int md_pwt_row_of(line_addr_t line);
  for (int e = 0; e < wf_mem_pkg::PWT_ENTRIES; e++) begin
    if (u_mem_md.u_pwt.state_q[e] == wf_mem_pkg::PWT_QUEUED && u_mem_md.u_pwt.line_q[e] == line)
    begin
      return e;
    end
  end
  return -1;
endfunction

// With AW held, three writes fill the AW register, the check stage and the pick register, so a
// fourth stays queued with its row unread. The flips are applied to that row, and the four
// writes then go out in order.
task automatic md_flip_queued(int first_line, logic [META_W-1:0] flips, int want_pwt_cls,
                              string what);
  line_addr_t              lines[4];
  logic       [META_W-1:0] codes[4];
  int                      row;

  md_aw_lines.delete();
  md_aw_users.delete();
  md_logs.delete();
  md_pwt_logs.delete();
  md_awready <= 1'b0;
  for (int i = 0; i < 4; i++) begin
    lines[i] = test_line(first_line + i);
    md_commit(trk_id_t'(20 + i), DIR_S, agent_vec_t'(16'h0101 << i));
    codes[i] = md_code(DIR_S, agent_vec_t'(16'h0101 << i));
    md_write(trk_id_t'(20 + i), lines[i]);
  end
  wait_cycles(10);
  check(md_aw_users.size() == 0, $sformatf("%s: AW held", what));
  row = md_pwt_row_of(lines[3]);
  check(row >= 0, $sformatf("%s: fourth write still queued", what));
  if (row >= 0) begin
    u_mem_md.u_pwt.g_meta.u_meta_rf.mem_q[row][META_W-1:0] ^= flips;
  end
  md_awready <= 1'b1;
  md_wait_aws(4, what);
  for (int i = 0; i < 4 && i < md_aw_users.size(); i++) begin
    check(md_aw_lines[i] == lines[i], $sformatf("%s: AW %0d in order", what, i));
  end
  for (int i = 0; i < 3 && i < md_aw_users.size(); i++) begin
    check(md_aw_users[i] == codes[i], $sformatf(
          "%s: write %0d clean, AWUSER %h, expected %h", what, i, md_aw_users[i], codes[i]));
  end
  if (md_aw_users.size() == 4) begin
    logic [META_W-1:0] want;
    want = (want_pwt_cls == ERR_META) ? codes[3] ^ flips : codes[3];
    check(md_aw_users[3] == want, $sformatf("%s: AWUSER %h, expected %h", what, md_aw_users[3], want
          ));
  end
  md_check_logs(md_logs, lines[3], -1, $sformatf("%s, committed state", what));
  md_check_logs(md_pwt_logs, lines[3], want_pwt_cls, $sformatf("%s, pending write", what));
endtask

task automatic test_md_pwt_meta_check();
  int                      single_bits[          4] = '{0, 9, 20, META_W - 1};
  line_addr_t              line;
  logic       [META_W-1:0] want       [line_addr_t];
  int                      sf_before;

  // Injection: the word goes out with data bits 0 and 1 inverted and is logged on AW
  md_pulse_pwt_inject();
  md_commit(9, DIR_S, 16'h0300);
  md_expect(9, test_line(1300), md_code(DIR_S, 16'h0300) ^ META_W'(3), -1, "pwt inject", ERR_META);

  // Used up by that write
  md_commit(9, DIR_E, 16'h0010);
  md_expect(9, test_line(1301), md_code(DIR_E, 16'h0010), -1, "pwt after inject");

  // Armed until the next write enters the table, however late, and not taken by a commit
  md_pulse_pwt_inject();
  wait_cycles(30);
  md_commit(10, DIR_I, 16'h0000);
  wait_cycles(30);
  md_expect(10, test_line(1302), md_code(DIR_I, 16'h0000) ^ META_W'(3), -1, "pwt inject late",
            ERR_META);

  // Two pulses while armed leave one error
  md_pulse_pwt_inject();
  md_pulse_pwt_inject();
  md_commit(11, DIR_S, 16'h0006);
  md_expect(11, test_line(1303), md_code(DIR_S, 16'h0006) ^ META_W'(3), -1, "pwt inject twice",
            ERR_META);
  md_expect(11, test_line(1304), md_code(DIR_S, 16'h0006), -1, "pwt inject twice, one error");

  // Single-bit errors in a data bit, a check bit and the parity bit of a stored row are
  // corrected, and the word goes out correctly coded
  foreach (single_bits[i]) begin
    md_flip_queued(1310 + 4 * i, META_W'(1) << single_bits[i], ERR_DIR_CE, $sformatf(
                   "pwt single bit %0d", single_bits[i]));
  end

  // Two flipped bits: uncorrectable, sent as stored
  md_flip_queued(1330, (META_W'(1) << 4) | (META_W'(1) << 13), ERR_META, "pwt double data bits");
  md_flip_queued(1334, (META_W'(1) << 19) | (META_W'(1) << 23), ERR_META,
                 "pwt double check and parity bits");

  // A write combining into the injected entry before AW stores its own word over the bad one
  md_aw_lines.delete();
  md_aw_users.delete();
  md_pwt_logs.delete();
  md_awready <= 1'b0;
  for (int i = 0; i < 3; i++) begin
    md_commit(trk_id_t'(30 + i), DIR_S, 16'h0001);
    md_write(trk_id_t'(30 + i), test_line(1340 + i));
  end
  md_pulse_pwt_inject();
  md_commit(33, DIR_E, 16'h0020);
  md_write(33, test_line(1343));
  wait_cycles(4);
  md_commit(34, DIR_E, 16'h0040);
  md_write(34, test_line(1343));
  wait_cycles(10);
  md_awready <= 1'b1;
  md_wait_aws(4, "pwt combine");
  if (md_aw_users.size() == 4) begin
    check(md_aw_lines[3] == test_line(1343) && md_aw_users[3] == md_code(DIR_E, 16'h0040),
          $sformatf("pwt combine: AWUSER %h of the newer write", md_aw_users[3]));
  end
  check(md_pwt_logs.size() == 0, "pwt combine: the rewritten row logs nothing");
  md_pwt_logs.delete();

  // No false alarm: random states through writes to distinct lines while AW stalls at random
  md_aw_lines.delete();
  md_aw_users.delete();
  md_pwt_logs.delete();
  md_aw_random = 1'b1;
  for (int i = 0; i < 120; i++) begin
    dir_state_e state;
    agent_vec_t vec;
    trk_id_t    t;
    t          = trk_id_t'(40 + (i % 48));
    state      = dir_state_e'($urandom_range(2));
    vec        = agent_vec_t'($urandom);
    line       = test_line(1400 + i);
    want[line] = md_code(state, vec);
    md_commit(t, state, vec);
    md_write(t, line);
  end
  md_aw_random = 1'b0;
  md_awready <= 1'b1;
  md_wait_aws(120, "pwt random");
  foreach (md_aw_users[i]) begin
    check(want.exists(md_aw_lines[i]) && want[md_aw_lines[i]] == md_aw_users[i], $sformatf(
          "pwt random: AWUSER %h of line %h", md_aw_users[i], md_aw_lines[i]));
  end
  check(md_pwt_logs.size() == 0 && md_logs.size() == 0, "pwt random: no log");
  md_pwt_logs.delete();
  md_logs.delete();

  // SF keeps no metadata per write: an injection there changes nothing
  sf_before = sf_pwt_logs;
  @(posedge clk);
  inject_pwt_meta <= 1'b1;
  @(posedge clk);
  inject_pwt_meta <= 1'b0;
  begin
    trk_id_t w;
    line = test_line(1600);
    get_trk(w);
    issue_write(w, line, '1, 0);
    wait_idle("pwt SF inject");
    check_memory("pwt SF inject");
  end
  check(sf_pwt_logs == sf_before, "pwt SF inject: no log");
endtask
