// Fabric unit testbench: ingress, snoop engine and egress wired as in the slice, with
// behavioral fabric, tracker, data buffer and directory models. Drivers act on the falling
// edge, monitors sample on the rising edge, and expected values come from the models.
module tb_wf_fabric;
  import wf_pkg::*;

  localparam slice_id_t SLICE = 4'd5;
  localparam int unsigned CH_SNP = 0;
  localparam int unsigned CH_RSP = 1;
  localparam int unsigned CH_DAT = 2;
  localparam int unsigned TIMEOUT = 200000;
  localparam int unsigned NUM_RCLS = 4;

  // Clock, reset and cycle count
  logic clk;
  logic rst_n;
  int unsigned cyc;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cyc <= cyc + 1;

  // Design signals
  logic                          dir_ing_init_done;
  logic                          cfg_ing_enable;
  logic                          fab_home_req_valid;
  req_msg_t                      fab_home_req;
  logic         [   NUM_CLS-1:0] home_fab_req_crd;
  logic                          fab_home_rsp_valid;
  rsp_msg_t                      fab_home_rsp;
  logic                          home_fab_rsp_crd;
  logic                          fab_home_dat_valid;
  dat_msg_t                      fab_home_dat;
  logic                          home_fab_dat_crd;
  logic                          home_fab_retry_valid;
  retry_msg_t                    home_fab_retry;
  logic                          fab_home_retry_ready;
  logic                          ing_trk_req_valid;
  ing_req_t                      ing_trk_req;
  logic         [NUM_RPOOLS-1:0] trk_ing_room;
  logic         [NUM_RPOOLS-1:0] trk_ing_admit;
  logic                          ing_trk_retry_valid;
  req_pool_e                     ing_trk_retry_rpool;
  logic                          ing_trk_grant_valid;
  req_pool_e                     ing_trk_grant_rpool;
  logic                          ing_trk_cancel_valid;
  req_pool_e                     ing_trk_cancel_rpool;
  logic                          ing_trk_rsp_valid;
  rsp_msg_t                      ing_trk_rsp;
  trk_id_t                       ing_datchk_id;
  agent_id_t                     ing_datchk_src;
  logic                          ing_datchk_beat;
  logic                          trk_ing_datchk_ok;
  logic      [BEATS-1:0]         trk_ing_datchk_beats;
  line_addr_t                    trk_ing_datchk_line;
  trk_id_t                       ing_trk_rsp_err_id;
  line_addr_t                    trk_ing_rsp_err_line;
  logic                          snp_ing_datchk_ok;
  logic                          ing_snp_rsp_valid;
  rsp_msg_t                      ing_snp_rsp;
  logic                          ing_buf_wr_valid;
  buf_wr_t                       ing_buf_wr;
  logic                          buf_ing_wr_ready;
  logic      [BUF_BANKS-1:0]     buf_ing_bank_free;
  logic                          ing_dat_done_valid;
  dat_done_t                     ing_dat_done;
  logic                          ing_egr_rsp_valid;
  rsp_msg_t                      ing_egr_rsp;
  logic                          egr_ing_rsp_ready;
  err_evt_t                      ing_ras_err;
  err_evt_t                      ing_rsp_ras_err;
  err_evt_t                      ing_dat_ras_err;
  perf_vec_t                     ing_perf;
  logic                          dir_res_valid;
  dir_result_t                   dir_res;
  logic                          snp_egr_valid;
  snp_msg_t                      snp_egr;
  logic                          egr_snp_ready;
  logic                          snp_trk_done_valid;
  snp_done_t                     snp_trk_done;
  logic                          evc_snp_valid;
  evict_req_t                    evc_snp;
  logic                          snp_evc_done_valid;
  snp_done_t                     snp_evc_done;
  logic                          snp_dir_stall;
  trk_id_t                       snp_trk_rsp_err_id;
  line_addr_t                    trk_snp_rsp_err_line;
  trk_id_t                       snp_trk_dat_err_id;
  line_addr_t                    trk_snp_dat_err_line;
  err_evt_t                      snp_ras_err;
  err_evt_t                      snp_dat_ras_err;
  perf_vec_t                     snp_perf;
  logic                          home_fab_snp_valid;
  snp_msg_t                      home_fab_snp;
  logic                          fab_home_snp_crd;
  logic                          trk_egr_rsp_valid;
  rsp_msg_t                      trk_egr_rsp;
  logic                          egr_trk_rsp_ready;
  logic                          home_fab_rsp_valid;
  rsp_msg_t                      home_fab_rsp;
  logic                          fab_home_rsp_crd;
  logic                          trk_egr_dat_valid;
  dat_rsp_req_t                  trk_egr_dat;
  logic                          egr_trk_dat_ready;
  logic                          egr_trk_dat_sent_valid;
  trk_id_t                       egr_trk_dat_sent_id;
  logic                          egr_buf_rd_valid;
  buf_rd_t                       egr_buf_rd;
  logic                          buf_egr_rd_ready;
  buf_rdata_t                    buf_egr_rdata;
  logic                          home_fab_dat_valid;
  dat_msg_t                      home_fab_dat;
  logic                          fab_home_dat_crd;

  wf_fab_ingress u_ingress (
      .clk                 (clk),
      .rst_n               (rst_n),
      .slice_id            (SLICE),
      .dir_ing_init_done   (dir_ing_init_done),
      .cfg_ing_enable      (cfg_ing_enable),
      .fab_home_req_valid  (fab_home_req_valid),
      .fab_home_req        (fab_home_req),
      .home_fab_req_crd    (home_fab_req_crd),
      .fab_home_rsp_valid  (fab_home_rsp_valid),
      .fab_home_rsp        (fab_home_rsp),
      .home_fab_rsp_crd    (home_fab_rsp_crd),
      .fab_home_dat_valid  (fab_home_dat_valid),
      .fab_home_dat        (fab_home_dat),
      .home_fab_dat_crd    (home_fab_dat_crd),
      .home_fab_retry_valid(home_fab_retry_valid),
      .home_fab_retry      (home_fab_retry),
      .fab_home_retry_ready(fab_home_retry_ready),
      .ing_trk_req_valid   (ing_trk_req_valid),
      .ing_trk_req         (ing_trk_req),
      .trk_ing_room        (trk_ing_room),
      .trk_ing_admit       (trk_ing_admit),
      .ing_trk_retry_valid (ing_trk_retry_valid),
      .ing_trk_retry_rpool (ing_trk_retry_rpool),
      .ing_trk_grant_valid (ing_trk_grant_valid),
      .ing_trk_grant_rpool (ing_trk_grant_rpool),
      .ing_trk_cancel_valid(ing_trk_cancel_valid),
      .ing_trk_cancel_rpool(ing_trk_cancel_rpool),
      .ing_trk_rsp_valid   (ing_trk_rsp_valid),
      .ing_trk_rsp         (ing_trk_rsp),
      .ing_datchk_id       (ing_datchk_id),
      .ing_datchk_src      (ing_datchk_src),
      .ing_datchk_beat     (ing_datchk_beat),
      .trk_ing_datchk_ok   (trk_ing_datchk_ok),
      .trk_ing_datchk_beats(trk_ing_datchk_beats),
      .trk_ing_datchk_line (trk_ing_datchk_line),
      .ing_trk_rsp_err_id  (ing_trk_rsp_err_id),
      .trk_ing_rsp_err_line(trk_ing_rsp_err_line),
      .snp_ing_datchk_ok   (snp_ing_datchk_ok),
      .ing_snp_rsp_valid   (ing_snp_rsp_valid),
      .ing_snp_rsp         (ing_snp_rsp),
      .ing_buf_wr_valid    (ing_buf_wr_valid),
      .ing_buf_wr          (ing_buf_wr),
      .buf_ing_wr_ready    (buf_ing_wr_ready),
      .buf_ing_bank_free   (buf_ing_bank_free),
      .ing_dat_done_valid  (ing_dat_done_valid),
      .ing_dat_done        (ing_dat_done),
      .ing_egr_rsp_valid   (ing_egr_rsp_valid),
      .ing_egr_rsp         (ing_egr_rsp),
      .egr_ing_rsp_ready   (egr_ing_rsp_ready),
      .ing_ras_err         (ing_ras_err),
      .ing_rsp_ras_err     (ing_rsp_ras_err),
      .ing_dat_ras_err     (ing_dat_ras_err),
      .ing_perf            (ing_perf)
  );

  wf_snoop u_snoop (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dir_res_valid       (dir_res_valid),
      .dir_res             (dir_res),
      .evc_snp_valid       (evc_snp_valid),
      .evc_snp             (evc_snp),
      .snp_egr_valid       (snp_egr_valid),
      .snp_egr             (snp_egr),
      .egr_snp_ready       (egr_snp_ready),
      .ing_snp_rsp_valid   (ing_snp_rsp_valid),
      .ing_snp_rsp         (ing_snp_rsp),
      .ing_datchk_id       (ing_datchk_id),
      .ing_datchk_src      (ing_datchk_src),
      .ing_datchk_beat     (ing_datchk_beat),
      .snp_ing_datchk_ok   (snp_ing_datchk_ok),
      .ing_dat_done_valid  (ing_dat_done_valid),
      .ing_dat_done        (ing_dat_done),
      .snp_trk_done_valid  (snp_trk_done_valid),
      .snp_trk_done        (snp_trk_done),
      .snp_evc_done_valid  (snp_evc_done_valid),
      .snp_evc_done        (snp_evc_done),
      .snp_dir_stall       (snp_dir_stall),
      .snp_trk_rsp_err_id  (snp_trk_rsp_err_id),
      .trk_snp_rsp_err_line(trk_snp_rsp_err_line),
      .snp_trk_dat_err_id  (snp_trk_dat_err_id),
      .trk_snp_dat_err_line(trk_snp_dat_err_line),
      .snp_ras_err         (snp_ras_err),
      .snp_dat_ras_err     (snp_dat_ras_err),
      .snp_perf            (snp_perf)
  );

  // Every entry's line, as the results of mk_res name it
  function automatic line_addr_t entry_line(trk_id_t id);
    return line_addr_t'(32'h1234_0000 + 32'(id));
  endfunction

  assign trk_snp_rsp_err_line = entry_line(snp_trk_rsp_err_id);
  assign trk_snp_dat_err_line = entry_line(snp_trk_dat_err_id);
  assign trk_ing_rsp_err_line = entry_line(ing_trk_rsp_err_id);
  assign trk_ing_datchk_line = entry_line(ing_datchk_id);

  wf_fab_egress u_egress (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .snp_egr_valid         (snp_egr_valid),
      .snp_egr               (snp_egr),
      .egr_snp_ready         (egr_snp_ready),
      .home_fab_snp_valid    (home_fab_snp_valid),
      .home_fab_snp          (home_fab_snp),
      .fab_home_snp_crd      (fab_home_snp_crd),
      .trk_egr_rsp_valid     (trk_egr_rsp_valid),
      .trk_egr_rsp           (trk_egr_rsp),
      .egr_trk_rsp_ready     (egr_trk_rsp_ready),
      .ing_egr_rsp_valid     (ing_egr_rsp_valid),
      .ing_egr_rsp           (ing_egr_rsp),
      .egr_ing_rsp_ready     (egr_ing_rsp_ready),
      .home_fab_rsp_valid    (home_fab_rsp_valid),
      .home_fab_rsp          (home_fab_rsp),
      .fab_home_rsp_crd      (fab_home_rsp_crd),
      .trk_egr_dat_valid     (trk_egr_dat_valid),
      .trk_egr_dat           (trk_egr_dat),
      .egr_trk_dat_ready     (egr_trk_dat_ready),
      .egr_trk_dat_sent_valid(egr_trk_dat_sent_valid),
      .egr_trk_dat_sent_id   (egr_trk_dat_sent_id),
      .egr_buf_rd_valid      (egr_buf_rd_valid),
      .egr_buf_rd            (egr_buf_rd),
      .buf_egr_rd_ready      (buf_egr_rd_ready),
      .buf_egr_rdata         (buf_egr_rdata),
      .home_fab_dat_valid    (home_fab_dat_valid),
      .home_fab_dat          (home_fab_dat),
      .fab_home_dat_crd      (fab_home_dat_crd)
  );

  // Check bookkeeping
  int n_pass;
  int n_fail;
  int test_errors;
  string test_name;

  function automatic void check(bit cond, string msg);
    if (!cond) begin
      test_errors++;
      $display("[%0d] FAIL %s: %s", cyc, test_name, msg);
    end
  endfunction

  task automatic begin_test(string name);
    test_name   = name;
    test_errors = 0;
    $display("[%0d] test %s", cyc, name);
  endtask

  task automatic end_test();
    if (test_errors == 0) begin
      n_pass++;
      $display("[%0d] pass %s", cyc, test_name);
    end else begin
      n_fail++;
      $display("[%0d] fail %s (%0d errors)", cyc, test_name, test_errors);
    end
  endtask

  // Reference decode, written from the message rules
  function automatic req_class_e ref_class(req_opcode_e opcode);
    if (opcode inside {REQ_VICTIM_CLEAN, REQ_VICTIM_DIRTY}) return CLS_VICTIM;
    if (opcode inside {REQ_IO_READ, REQ_IO_WRITE, REQ_IO_WRITE_PARTIAL}) return CLS_IO;
    return CLS_COH;
  endfunction

  function automatic req_pool_e ref_rpool(req_opcode_e opcode, agent_id_t src);
    case (ref_class(
        opcode
    ))
      CLS_VICTIM: return RPOOL_VICTIM;
      CLS_COH: return RPOOL_COH;
      default: begin
        if (opcode == REQ_IO_READ) return RPOOL_IO_READ;
        return (src == 5'd16) ? RPOOL_IO0 : RPOOL_IO1;
      end
    endcase
  endfunction

  function automatic addr_t line_addr_of(int unsigned index, slice_id_t slice);
    return {22'(index), 16'h0, slice, 6'h0};
  endfunction

  function automatic req_msg_t mk_req(agent_id_t src, req_opcode_e opcode, agent_txn_t txn,
                                      addr_t addr, bit granted);
    req_msg_t msg;
    msg = '0;
    msg.opcode = opcode;
    msg.src = src;
    msg.txn = txn;
    msg.addr = addr;
    msg.atomic_op = ATM_ADD;
    msg.granted = granted;
    return msg;
  endfunction

  // Data buffer contents as seen by the egress
  function automatic beat_data_t buf_pattern(trk_id_t slot, logic beat);
    beat_data_t data;
    for (int i = 0; i < 8; i++) begin
      data[i*32+:32] = {8'(slot), 7'(i), beat, 16'hA5C3 ^ 16'(slot * 37 + i)};
    end
    return data;
  endfunction

  function automatic logic buf_poison(trk_id_t slot, logic beat);
    return (slot % 5 == 3) && beat;
  endfunction

  // Event logs filled at the clock edge
  typedef struct {
    int unsigned cyc;
    req_msg_t msg;
  } port_req_ev_t;
  typedef struct {
    int unsigned cyc;
    ing_req_t req;
    logic [NUM_RPOOLS-1:0] room;
  } trk_req_ev_t;
  typedef struct {
    int unsigned cyc;
    req_pool_e rpool;
    logic [NUM_RPOOLS-1:0] room;
  } grant_ev_t;
  typedef struct {
    int unsigned cyc;
    retry_msg_t  msg;
  } retry_ev_t;
  typedef struct {
    int unsigned cyc;
    rsp_msg_t msg;
  } rsp_ev_t;
  typedef struct {
    int unsigned cyc;
    snp_msg_t msg;
  } snp_ev_t;
  typedef struct {
    int unsigned cyc;
    dat_msg_t msg;
  } dat_ev_t;
  typedef struct {
    int unsigned cyc;
    buf_wr_t wr;
  } buf_wr_ev_t;
  typedef struct {
    int unsigned cyc;
    dat_done_t   done;
  } dat_done_ev_t;
  typedef struct {
    int unsigned cyc;
    err_evt_t err;
    int source;
  } err_ev_t;
  typedef struct {
    int unsigned cyc;
    snp_done_t   done;
  } snp_done_ev_t;
  typedef struct {
    int unsigned cyc;
    trk_id_t id;
  } sent_ev_t;
  typedef struct {
    int unsigned cyc;
    req_pool_e   rpool;
  } cancel_ev_t;
  // The request side at the REQ port and at the tracker, every cycle
  typedef struct {
    int unsigned cyc;
    bit arrive;
    bit arrive_granted;
    req_pool_e arrive_rpool;
    bit trk;
    bit trk_granted;
    req_pool_e trk_rpool;
    bit retry;
    req_pool_e retry_rpool;
    bit grant;
    req_pool_e grant_rpool;
    bit cancel;
    req_pool_e cancel_rpool;
    logic [NUM_RPOOLS-1:0] room;
    logic [NUM_RPOOLS-1:0] admit;
  } cyc_ev_t;

  port_req_ev_t port_req_log  [       $];
  trk_req_ev_t  trk_req_log   [       $];
  grant_ev_t    grant_log     [       $];
  retry_ev_t    retry_log     [       $];
  rsp_ev_t      trk_rsp_log   [       $];
  rsp_ev_t      snp_rsp_log   [       $];
  buf_wr_ev_t   buf_wr_log    [       $];
  dat_done_ev_t dat_done_log  [       $];
  err_ev_t      ing_err_log   [       $];
  err_ev_t      snp_err_log   [       $];
  snp_done_ev_t done_log      [       $];
  snp_done_ev_t evc_done_log  [       $];
  snp_ev_t      out_snp_log   [       $];
  rsp_ev_t      out_rsp_log   [       $];
  dat_ev_t      out_dat_log   [       $];
  sent_ev_t     dat_sent_log  [       $];
  cancel_ev_t   cancel_log    [       $];
  cyc_ev_t      cyc_log       [       $];
  int unsigned  res_cyc_log   [       $];
  int unsigned  req_crd_total [ NUM_CLS];
  int unsigned  rsp_crd_total;
  int unsigned  dat_crd_total;
  int unsigned  perf_count    [NUM_PERF];
  int           req_crd       [ NUM_CLS];
  int           rsp_crd;
  int           dat_crd;

  // Outbound credit model: a fabric pool per channel, returned after a random delay
  int unsigned  out_pool      [       3];
  int unsigned  out_delay_max [       3];
  bit           out_hold      [       3];
  int unsigned  out_due       [       3] [$];
  int           out_have      [       3];
  logic         out_crd       [       3];

  assign fab_home_snp_crd = out_crd[CH_SNP];
  assign fab_home_rsp_crd = out_crd[CH_RSP];
  assign fab_home_dat_crd = out_crd[CH_DAT];

  always @(posedge clk) begin
    if (rst_n) begin
      if (fab_home_req_valid) port_req_log.push_back('{cyc, fab_home_req});
      if (ing_trk_req_valid) trk_req_log.push_back('{cyc, ing_trk_req, trk_ing_room});
      if (ing_trk_grant_valid) grant_log.push_back('{cyc, ing_trk_grant_rpool, trk_ing_room});
      if (home_fab_retry_valid && fab_home_retry_ready) retry_log.push_back('{cyc, home_fab_retry});
      if (ing_trk_rsp_valid) trk_rsp_log.push_back('{cyc, ing_trk_rsp});
      if (ing_snp_rsp_valid) snp_rsp_log.push_back('{cyc, ing_snp_rsp});
      if (ing_buf_wr_valid && buf_ing_wr_ready) buf_wr_log.push_back('{cyc, ing_buf_wr});
      if (ing_dat_done_valid) dat_done_log.push_back('{cyc, ing_dat_done});
      if (ing_ras_err.hit != '0) ing_err_log.push_back('{cyc, ing_ras_err, 0});
      if (ing_rsp_ras_err.hit != '0) ing_err_log.push_back('{cyc, ing_rsp_ras_err, 1});
      if (ing_dat_ras_err.hit != '0) ing_err_log.push_back('{cyc, ing_dat_ras_err, 2});
      if (snp_ras_err.hit != '0) snp_err_log.push_back('{cyc, snp_ras_err, 0});
      if (snp_dat_ras_err.hit != '0) snp_err_log.push_back('{cyc, snp_dat_ras_err, 1});
      if (ing_trk_cancel_valid) cancel_log.push_back('{cyc, ing_trk_cancel_rpool});
      cyc_log.push_back('{
          cyc,
          fab_home_req_valid,
          fab_home_req.granted,
          ref_rpool(fab_home_req.opcode, fab_home_req.src),
          ing_trk_req_valid,
          ing_trk_req.msg.granted,
          ing_trk_req.rpool,
          ing_trk_retry_valid,
          ing_trk_retry_rpool,
          ing_trk_grant_valid,
          ing_trk_grant_rpool,
          ing_trk_cancel_valid,
          ing_trk_cancel_rpool,
          trk_ing_room,
          trk_ing_admit
      });
      if (snp_trk_done_valid) done_log.push_back('{cyc, snp_trk_done});
      if (snp_evc_done_valid) evc_done_log.push_back('{cyc, snp_evc_done});
      if (dir_res_valid) res_cyc_log.push_back(cyc);
      if (egr_trk_dat_sent_valid) dat_sent_log.push_back('{cyc, egr_trk_dat_sent_id});
      for (int c = 0; c < NUM_CLS; c++) begin
        if (home_fab_req_crd[c]) begin
          req_crd_total[c]++;
          req_crd[c]++;
        end
      end
      if (home_fab_rsp_crd) begin
        rsp_crd_total++;
        rsp_crd++;
      end
      if (home_fab_dat_crd) begin
        dat_crd_total++;
        dat_crd++;
      end
      for (int p = 0; p < NUM_PERF; p++) begin
        if (ing_perf[p] || snp_perf[p]) perf_count[p]++;
      end

      // Outbound channels, checked against the credits this model handed out before this cycle
      if (home_fab_snp_valid) begin
        out_snp_log.push_back('{cyc, home_fab_snp});
        check(out_have[CH_SNP] > 0, "SNP sent without a credit");
        out_have[CH_SNP]--;
        out_due[CH_SNP].push_back(cyc + 1 + $urandom_range(0, out_delay_max[CH_SNP]));
      end
      if (home_fab_rsp_valid) begin
        out_rsp_log.push_back('{cyc, home_fab_rsp});
        check(out_have[CH_RSP] > 0, "RSP sent without a credit");
        out_have[CH_RSP]--;
        out_due[CH_RSP].push_back(cyc + 1 + $urandom_range(0, out_delay_max[CH_RSP]));
      end
      if (home_fab_dat_valid) begin
        out_dat_log.push_back('{cyc, home_fab_dat});
        check(out_have[CH_DAT] > 0, "DAT sent without a credit");
        out_have[CH_DAT]--;
        out_due[CH_DAT].push_back(cyc + 1 + $urandom_range(0, out_delay_max[CH_DAT]));
      end
      for (int ch = 0; ch < 3; ch++) begin
        if (out_crd[ch]) out_have[ch]++;
      end
    end else begin
      check(home_fab_req_crd == '0 && !home_fab_rsp_crd && !home_fab_dat_crd,
            "credit during reset");
    end
  end

  always @(negedge clk) begin
    for (int ch = 0; ch < 3; ch++) begin
      out_crd[ch] = 1'b0;
      if (rst_n && !out_hold[ch]) begin
        foreach (out_due[ch][i]) begin
          if (out_due[ch][i] <= cyc) begin
            out_due[ch].delete(i);
            out_crd[ch] = 1'b1;
            break;
          end
        end
      end
    end
  end

  // Inbound fabric drivers, one message a cycle per channel while a credit is held
  req_msg_t req_tx_q           [$];
  rsp_msg_t rsp_tx_q           [$];
  dat_msg_t dat_tx_q           [$];
  bit       retry_ready_random;
  bit       retry_block;

  always @(negedge clk) begin
    fab_home_req_valid = 1'b0;
    fab_home_rsp_valid = 1'b0;
    fab_home_dat_valid = 1'b0;
    if (rst_n) begin
      if (req_tx_q.size() != 0 && req_crd[ref_class(req_tx_q[0].opcode)] > 0) begin
        fab_home_req = req_tx_q.pop_front();
        fab_home_req_valid = 1'b1;
        req_crd[ref_class(fab_home_req.opcode)]--;
      end
      if (rsp_tx_q.size() != 0 && rsp_crd > 0) begin
        fab_home_rsp = rsp_tx_q.pop_front();
        fab_home_rsp_valid = 1'b1;
        rsp_crd--;
      end
      if (dat_tx_q.size() != 0 && dat_crd > 0) begin
        fab_home_dat = dat_tx_q.pop_front();
        fab_home_dat_valid = 1'b1;
        dat_crd--;
      end
    end
    fab_home_retry_ready = !retry_block && (retry_ready_random ? 1'($urandom_range(0, 1)) : 1'b1);
  end

  // A resend that the home must refuse: every other one for another slice, the rest, where the
  // class allows it, an undefined opcode
  int unsigned spoiled;

  function automatic req_msg_t spoil(req_msg_t msg);
    if (spoiled % 2 == 0 || ref_class(msg.opcode) != CLS_COH) begin
      msg.addr[SLICE_LSB+:SLICE_W] = msg.addr[SLICE_LSB+:SLICE_W] ^ 4'h3;
    end else begin
      msg.opcode = req_opcode_e'(4'd9);
    end
    spoiled++;
    return msg;
  endfunction

  // Agent model of the retry path: a RetryAck parks the request, a CreditGrant resends the
  // agent's oldest parked request of that class with granted set, behind the requests waiting to
  // be sent or, with resend_first, ahead of them
  typedef struct {
    int unsigned due;
    req_msg_t msg;
  } regrant_t;

  bit          auto_grant;
  bit          resend_first;
  bit          spoil_grants;
  int unsigned grant_delay_max;
  req_msg_t    req_by_key      [bit  [12:0]];
  req_msg_t    retried_q       [32]          [NUM_RCLS] [$];
  regrant_t    regrant_q       [ $];
  int unsigned retries_of      [32]          [NUM_RCLS];
  int unsigned grants_of       [32]          [NUM_RCLS];

  always @(posedge clk) begin
    if (rst_n) begin
      if (fab_home_req_valid) req_by_key[{fab_home_req.src, fab_home_req.txn}] = fab_home_req;
      if (home_fab_retry_valid && fab_home_retry_ready) begin
        if (home_fab_retry.opcode == RTY_RETRY_ACK) begin
          retries_of[home_fab_retry.tgt][home_fab_retry.cls]++;
          if (req_by_key.exists({home_fab_retry.tgt, home_fab_retry.txn})) begin
            retried_q[home_fab_retry.tgt][home_fab_retry.cls].push_back(
                req_by_key[{home_fab_retry.tgt, home_fab_retry.txn}]);
          end else begin
            check(0, "RetryAck for a request never sent");
          end
        end else begin
          grants_of[home_fab_retry.tgt][home_fab_retry.cls]++;
          if (retried_q[home_fab_retry.tgt][home_fab_retry.cls].size() == 0) begin
            check(0, $sformatf(
                  "CreditGrant to agent %0d class %0d with nothing retried",
                  home_fab_retry.tgt,
                  home_fab_retry.cls
                  ));
          end else if (auto_grant) begin
            req_msg_t msg;
            msg = retried_q[home_fab_retry.tgt][home_fab_retry.cls].pop_front();
            msg.granted = 1'b1;
            if (spoil_grants) msg = spoil(msg);
            regrant_q.push_back('{cyc + $urandom_range(0, grant_delay_max), msg});
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    for (int i = 0; i < regrant_q.size(); i++) begin
      if (regrant_q[i].due <= cyc) begin
        if (resend_first) req_tx_q.push_front(regrant_q[i].msg);
        else req_tx_q.push_back(regrant_q[i].msg);
        regrant_q.delete(i);
        break;
      end
    end
  end

  // Tracker model. Room and admit come from the test, or from the tracker's own pool accounting
  // with entries released by the test.
  logic [NUM_RPOOLS-1:0] room;
  logic [NUM_RPOOLS-1:0] admit;
  bit trk_ok_tab[TRK_ENTRIES][32];
  bit [BEATS-1:0] trk_beats_tab[TRK_ENTRIES];
  rsp_msg_t trk_rsp_q[$];
  dat_rsp_req_t trk_dat_q[$];

  bit use_pool;
  logic [NUM_RPOOLS-1:0] pool_room;
  logic [NUM_RPOOLS-1:0] pool_admit;
  pool_e pool_alloc_pool;
  logic pool_rel_valid;
  pool_e pool_rel_pool;
  logic [TRK_CNT_W-1:0] pool_used[NUM_POOLS];
  logic [TRK_CNT_W-1:0] pool_grant_rsv[NUM_RPOOLS];
  logic [TRK_CNT_W-1:0] pool_grant_shr[NUM_RPOOLS];
  pool_e pool_entries[$];

  wf_trk_pool u_pool (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (ing_trk_req_valid),
      .alloc_rpool  (ing_trk_req.rpool),
      .alloc_granted(ing_trk_req.msg.granted),
      .alloc_pool   (pool_alloc_pool),
      .grant_valid  (ing_trk_grant_valid),
      .grant_rpool  (ing_trk_grant_rpool),
      .cancel_valid (ing_trk_cancel_valid),
      .cancel_rpool (ing_trk_cancel_rpool),
      .retry_valid  (ing_trk_retry_valid),
      .retry_rpool  (ing_trk_retry_rpool),
      .rel_valid    (pool_rel_valid),
      .rel_pool     (pool_rel_pool),
      .hold_want    (1'b0),
      .hold_take    (),
      .hold_pool    (),
      .room         (pool_room),
      .admit        (pool_admit),
      .used         (pool_used),
      .grant_rsv    (pool_grant_rsv),
      .grant_shr    (pool_grant_shr)
  );

  assign trk_ing_room  = use_pool ? pool_room : room;
  assign trk_ing_admit = use_pool ? pool_admit : room & admit;

  always @(posedge clk) begin
    if (rst_n && ing_trk_req_valid) pool_entries.push_back(pool_alloc_pool);
  end

  // Pool model, from the admission rules: entries in use per pool, claims of unspent grants and
  // grants owed per retry pool. While the pool drives the ingress its room, admit and charges
  // must match, and admissions beside owed grants are counted, apart for a pool at its cap.
  int m_used[NUM_POOLS];
  int m_rsv[NUM_RPOOLS];
  int m_shr[NUM_RPOOLS];
  int m_owed[NUM_RPOOLS];
  int unsigned admit_beside_owed;
  int unsigned admit_at_cap;

  // Grants the pool can still make: those owed, up to the cap less the grants unspent
  function automatic int m_can_grant(req_pool_e rpool);
    int left;
    left = int'(GRANT_CAP) - m_rsv[rpool] - m_shr[rpool];
    if (left < 0) left = 0;
    return (m_owed[rpool] < left) ? m_owed[rpool] : left;
  endfunction

  function automatic pool_e m_own_pool(req_pool_e rpool);
    case (rpool)
      RPOOL_VICTIM: return POOL_VICTIM;
      RPOOL_IO0: return POOL_IO0;
      RPOOL_IO1: return POOL_IO1;
      default: return POOL_SHARED;
    endcase
  endfunction

  function automatic int m_own_free(req_pool_e rpool);
    case (rpool)
      RPOOL_VICTIM: return RSV_VICTIM - m_used[POOL_VICTIM] - m_rsv[rpool];
      RPOOL_IO0: return RSV_IO - m_used[POOL_IO0] - m_rsv[rpool];
      RPOOL_IO1: return RSV_IO - m_used[POOL_IO1] - m_rsv[rpool];
      default: return 0;
    endcase
  endfunction

  function automatic int m_shared_free();
    int n;
    n = POOL_SHARED_SIZE - m_used[POOL_SHARED];
    foreach (m_shr[p]) n -= m_shr[p];
    return n;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (m_used[i]) m_used[i] = 0;
      foreach (m_rsv[p]) begin
        m_rsv[p]  = 0;
        m_shr[p]  = 0;
        m_owed[p] = 0;
      end
      admit_beside_owed = 0;
      admit_at_cap = 0;
    end else begin
      req_pool_e rp;
      pool_e charge;

      if (use_pool) begin
        for (int p = 0; p < NUM_RPOOLS; p++) begin
          rp = req_pool_e'(p);
          check(pool_room[p] == (m_own_free(rp) > 0 || m_shared_free() > 0), $sformatf(
                "pool %0d room %0d, model %0d own and %0d shared free", p, pool_room[p],
                m_own_free(rp), m_shared_free()));
          check(pool_admit[p] == (m_own_free(rp) + m_shared_free() > m_can_grant(rp)), $sformatf(
                "pool %0d admit %0d, model %0d free, %0d owed, %0d unspent", p, pool_admit[p],
                m_own_free(rp) + m_shared_free(), m_owed[p], m_rsv[p] + m_shr[p]));
        end
      end

      // Charge from the counts at the start of the cycle, then release, allocation, cancel, grant
      charge = POOL_SHARED;
      if (ing_trk_req_valid) begin
        rp = ing_trk_req.rpool;
        if (ing_trk_req.msg.granted) charge = (m_rsv[rp] > 0) ? m_own_pool(rp) : POOL_SHARED;
        else charge = (m_own_free(rp) > 0) ? m_own_pool(rp) : POOL_SHARED;
        if (use_pool) begin
          check(pool_alloc_pool == charge, $sformatf(
                "request of pool %0d charged to %0d, model %0d", rp, pool_alloc_pool, charge));
          if (!ing_trk_req.msg.granted && m_owed[rp] > 0) begin
            admit_beside_owed++;
            if (m_rsv[rp] + m_shr[rp] == int'(GRANT_CAP)) admit_at_cap++;
          end
        end
      end
      if (pool_rel_valid) m_used[pool_rel_pool]--;
      if (ing_trk_req_valid) begin
        rp = ing_trk_req.rpool;
        m_used[charge]++;
        if (ing_trk_req.msg.granted) begin
          if (charge == POOL_SHARED) m_shr[rp]--;
          else m_rsv[rp]--;
        end
      end
      if (ing_trk_cancel_valid) begin
        rp = ing_trk_cancel_rpool;
        if (m_rsv[rp] > 0) m_rsv[rp]--;
        else m_shr[rp]--;
      end
      if (ing_trk_grant_valid) begin
        rp = ing_trk_grant_rpool;
        m_owed[rp]--;
        if (m_own_free(rp) > 0) m_rsv[rp]++;
        else m_shr[rp]++;
      end
      if (ing_trk_retry_valid) m_owed[ing_trk_retry_rpool]++;
    end
  end

  // Release one allocated entry of a pool
  task automatic pool_release(pool_e pool);
    int index;
    index = -1;
    foreach (pool_entries[i]) begin
      if (index < 0 && pool_entries[i] == pool) index = i;
    end
    check(index >= 0, $sformatf("no entry of pool %0d to release", pool));
    if (index < 0) return;
    pool_entries.delete(index);
    @(negedge clk);
    pool_rel_valid = 1'b1;
    pool_rel_pool  = pool;
    @(negedge clk);
    pool_rel_valid = 1'b0;
  endtask
  assign trk_ing_datchk_ok = trk_ok_tab[ing_datchk_id][ing_datchk_src];
  assign trk_ing_datchk_beats = trk_beats_tab[ing_datchk_id];

  // With trk_beats_follow set, the model records each written WR_DATA beat as the tracker does,
  // visible from the next cycle. The table is updated on the falling edge, clear of the sink's flops.
  bit trk_beats_follow;
  dat_done_t trk_beats_news[$];

  always @(posedge clk) begin
    if (rst_n && trk_beats_follow && ing_dat_done_valid && ing_dat_done.opcode == DAT_WR_DATA) begin
      trk_beats_news.push_back(ing_dat_done);
    end
  end

  always @(negedge clk) begin
    while (trk_beats_news.size() != 0) begin
      dat_done_t done;
      done = trk_beats_news.pop_front();
      trk_beats_tab[done.trk_id][done.beat] = 1'b1;
    end
  end

  bit trk_rsp_taken;
  bit trk_dat_taken;

  always @(posedge clk) begin
    trk_rsp_taken = trk_egr_rsp_valid && egr_trk_rsp_ready;
    trk_dat_taken = trk_egr_dat_valid && egr_trk_dat_ready;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      trk_egr_rsp_valid = 1'b0;
      trk_egr_dat_valid = 1'b0;
    end else begin
      if (trk_rsp_taken) trk_egr_rsp_valid = 1'b0;
      if (trk_dat_taken) trk_egr_dat_valid = 1'b0;
      trk_rsp_taken = 1'b0;
      trk_dat_taken = 1'b0;
      if (!trk_egr_rsp_valid && trk_rsp_q.size() != 0) begin
        trk_egr_rsp = trk_rsp_q.pop_front();
        trk_egr_rsp_valid = 1'b1;
      end
      if (!trk_egr_dat_valid && trk_dat_q.size() != 0) begin
        trk_egr_dat = trk_dat_q.pop_front();
        trk_egr_dat_valid = 1'b1;
      end
    end
  end

  // Data buffer model
  // In random mode memory read data takes a random bank half of the cycles, as in the buffer
  bit buf_random;
  bit buf_mem_busy;
  int buf_mem_bank;
  int buf_block_bank;

  always @(negedge clk) begin
    buf_mem_busy = buf_random && 1'($urandom_range(0, 1));
    buf_mem_bank = $urandom_range(0, BUF_BANKS - 1);
    buf_ing_bank_free = '1;
    if (buf_mem_busy) buf_ing_bank_free[buf_mem_bank] = 1'b0;
    if (buf_block_bank >= 0) buf_ing_bank_free[buf_block_bank] = 1'b0;
    buf_egr_rd_ready = buf_random ? 1'($urandom_range(0, 1)) : 1'b1;
  end

  assign buf_ing_wr_ready = buf_ing_bank_free[{ing_buf_wr.beat, ing_buf_wr.slot[0]}];

  always @(posedge clk) begin
    if (egr_buf_rd_valid && buf_egr_rd_ready) begin
      buf_egr_rdata.data   <= buf_pattern(egr_buf_rd.slot, egr_buf_rd.beat);
      buf_egr_rdata.poison <= buf_poison(egr_buf_rd.slot, egr_buf_rd.beat);
    end else begin
      buf_egr_rdata <= 'x;
    end
  end

  // Directory results
  task automatic drive_res(dir_result_t res);
    @(negedge clk);
    dir_res_valid = 1'b1;
    dir_res = res;
    @(negedge clk);
    dir_res_valid = 1'b0;
  endtask

  function automatic dir_result_t mk_res(trk_id_t trk_id, agent_id_t req_agent);
    dir_result_t res;
    res = '0;
    res.trk_id = trk_id;
    res.opcode = REQ_READ_UNIQUE;
    res.req_agent = req_agent;
    res.req_txn = 8'(trk_id) ^ 8'h5A;
    res.line_addr = line_addr_t'(32'h1234_0000 + 32'(trk_id));
    res.grant_state = GS_E;
    return res;
  endfunction

  // Reset and bring-up
  task automatic clear_logs();
    port_req_log.delete();
    trk_req_log.delete();
    grant_log.delete();
    retry_log.delete();
    trk_rsp_log.delete();
    snp_rsp_log.delete();
    buf_wr_log.delete();
    dat_done_log.delete();
    ing_err_log.delete();
    snp_err_log.delete();
    done_log.delete();
    out_snp_log.delete();
    out_rsp_log.delete();
    out_dat_log.delete();
    dat_sent_log.delete();
    cancel_log.delete();
    cyc_log.delete();
    res_cyc_log.delete();
  endtask

  task automatic reset_dut(bit init_done, bit enable);
    @(negedge clk);
    rst_n = 1'b0;
    dir_ing_init_done = 1'b0;
    cfg_ing_enable = enable;
    dir_res_valid = 1'b0;
    dir_res = '0;
    room = '0;
    admit = '1;
    use_pool = 1'b0;
    pool_rel_valid = 1'b0;
    pool_rel_pool = POOL_SHARED;
    pool_entries.delete();
    req_tx_q.delete();
    rsp_tx_q.delete();
    dat_tx_q.delete();
    trk_rsp_q.delete();
    trk_dat_q.delete();
    foreach (trk_ok_tab[i, j]) trk_ok_tab[i][j] = 1'b0;
    foreach (trk_beats_tab[i]) trk_beats_tab[i] = '0;
    trk_beats_follow = 1'b0;
    trk_beats_news.delete();
    buf_block_bank = -1;
    retry_ready_random = 1'b0;
    retry_block = 1'b0;
    buf_random = 1'b0;
    for (int c = 0; c < NUM_CLS; c++) begin
      req_crd_total[c] = 0;
      req_crd[c] = 0;
    end
    rsp_crd_total = 0;
    dat_crd_total = 0;
    rsp_crd = 0;
    dat_crd = 0;
    foreach (perf_count[p]) perf_count[p] = 0;
    for (int ch = 0; ch < 3; ch++) begin
      out_due[ch].delete();
      out_have[ch] = 0;
      for (int i = 0; i < int'(out_pool[ch]); i++) out_due[ch].push_back(0);
    end
    clear_logs();
    auto_grant = 1'b0;
    resend_first = 1'b0;
    spoil_grants = 1'b0;
    spoiled = 0;
    grant_delay_max = 0;
    req_by_key.delete();
    regrant_q.delete();
    foreach (retried_q[a, c]) retried_q[a][c].delete();
    foreach (retries_of[a, c]) retries_of[a][c] = 0;
    foreach (grants_of[a, c]) grants_of[a][c] = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    dir_ing_init_done = init_done;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_req_credits();
    int guard;
    guard = 0;
    while ((req_crd_total[0] < REQ_Q_DEPTH || req_crd_total[1] < REQ_Q_DEPTH ||
            req_crd_total[2] < REQ_Q_DEPTH) && guard < 100) begin
      @(negedge clk);
      guard++;
    end
    check(guard < 100, "request credits not handed out");
  endtask

  // Count of error events of one class in a log
  function automatic int count_err(err_ev_t log[$], err_class_e cls);
    int n;
    n = 0;
    foreach (log[i]) if (log[i].err.hit[cls]) n++;
    return n;
  endfunction

  `include "tb_fabric_tests.svh"
  `include "tb_fabric_evict_tests.svh"

  initial begin
    int seed;
    n_pass = 0;
    n_fail = 0;
    cyc = 0;
    rst_n = 1'b0;
    dir_ing_init_done = 1'b0;
    cfg_ing_enable = 1'b0;
    dir_res_valid = 1'b0;
    dir_res = '0;
    evc_snp_valid = 1'b0;
    evc_snp = '0;
    room = '0;
    admit = '1;
    use_pool = 1'b0;
    pool_rel_valid = 1'b0;
    trk_egr_rsp_valid = 1'b0;
    trk_egr_dat_valid = 1'b0;
    for (int ch = 0; ch < 3; ch++) begin
      out_hold[ch] = 1'b0;
      out_delay_max[ch] = 0;
    end
    out_pool[CH_SNP] = 8;
    out_pool[CH_RSP] = 8;
    out_pool[CH_DAT] = 16;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    test_credits_after_init();
    test_accept_timing();
    test_retry_grant();
    test_retry_grant_join();
    test_io_victim_pools();
    test_request_errors();
    test_request_errors_same_cycle();
    test_grant_cancel();
    test_retry_turns();
    test_admit_grant_turns();
    test_admit_beside_retried();
    test_retry_hold();
    test_hold_others_pass();
    test_victim_yield();
    test_grant_cap();
    test_admit_at_cap();
    test_io_read_class();
    test_inbound_rsp();
    test_inbound_dat();
    test_inbound_dat_bank();
    test_inbound_dat_repeat();
    test_egress_dat_back_to_back();
    test_egress_dat_throttled();
    test_egress_rsp_arbitration();
    test_snoop_forward_timing();
    test_snoop_forwards_first();
    test_snoop_invwb_responses();
    test_snoop_forward_responses();
    test_snoop_data_beats();
    test_snoop_same_cycle_dones();
    test_snoop_same_cycle_errors();
    test_snoop_evict_answers();
    test_snoop_evict_beside_results();

    $display("fabric: %0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) begin
      $fatal(1, "fabric unit tests failed");
    end
    $finish;
  end

  initial begin
    #(2 * TIMEOUT);
    $display("fabric: %0d passed, %0d failed (timeout)", n_pass, n_fail + 1);
    $fatal(1, "fabric unit tests timed out");
  end

endmodule
