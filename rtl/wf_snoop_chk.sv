// Assertions for the snoop engine
// The checker reads only the fields it checks, and its disable iff samples the asynchronous
// reset on the clock
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module wf_snoop_chk
  import wf_pkg::*;
#(
    parameter  int unsigned FWD_Q_DEPTH = 16,
    localparam int unsigned FWD_CNT_W   = $clog2(FWD_Q_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic        dir_res_valid,
    input dir_result_t dir_res,
    input logic        evc_snp_valid,
    input evict_req_t  evc_snp,

    input logic     snp_egr_valid,
    input snp_msg_t snp_egr,

    input logic                 fwd_push,
    input logic                 fwd_in_ready,
    input logic                 fwd_valid,
    input logic [FWD_CNT_W-1:0] fwd_count,
    input logic                 exp_push,
    input logic                 exp_in_ready,
    input logic                 out_push,
    input logic                 out_in_ready,
    input logic                 evc_push,
    input logic                 evc_in_ready,

    input agent_vec_t pend_q     [TRK_ENTRIES],
    input trk_vec_t   done_pend_q,

    input logic      snp_trk_done_valid,
    input snp_done_t snp_trk_done,
    input logic      snp_evc_done_valid,
    input snp_done_t snp_evc_done
);

  // Queues
  a_fwd_q_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_push |-> fwd_in_ready);
  a_exp_q_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) exp_push |-> exp_in_ready);
  a_out_q_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_in_ready);
  a_evc_q_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) evc_push |-> evc_in_ready);

  // An eviction names an entry that is not the result's, and has holders to snoop
  a_evc_other_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      evc_snp_valid && dir_res_valid |-> evc_snp.trk_id != dir_res.trk_id);
  a_evc_load_idle_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      evc_snp_valid |-> (pend_q[evc_snp.trk_id] == '0) && !done_pend_q[evc_snp.trk_id]);

  // Forwards go out ahead of invalidations, and the cycle after their result
  a_fwd_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_valid |-> snp_egr_valid &&
      (snp_egr.opcode inside {SNP_FWD_SHARED, SNP_FWD_UNIQUE, SNP_FWD_ONCE}));

  a_fwd_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_res_valid && dir_res.fwd && (fwd_count == '0) |=>
      snp_egr_valid && (snp_egr.home_txn == $past(
      dir_res.trk_id
  )) && (snp_egr.opcode == $past(
      dir_res.fwd_opcode
  )) && (snp_egr.tgt == $past(
      dir_res.fwd_tgt
  )));

  a_fwd_tgt_caching :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_res_valid && dir_res.fwd |-> dir_res.fwd_tgt < AGENT_W'(NUM_CACHE_AGENTS));

  // A result loads only an entry that owes nothing
  a_load_idle_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_res_valid |-> (pend_q[dir_res.trk_id] == '0) && !done_pend_q[dir_res.trk_id]);

  // A done names an entry whose responses are all in
  a_done_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_trk_done_valid |-> pend_q[snp_trk_done.trk_id] == '0);
  a_evc_done_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_evc_done_valid |-> pend_q[snp_evc_done.trk_id] == '0);
  a_done_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(snp_trk_done_valid && snp_evc_done_valid));

  // The pending mask gains targets only from a result or an eviction for its own entry
  agent_vec_t pend_prev_q      [TRK_ENTRIES];
  logic       prev_valid_q;
  logic       res_prev_valid_q;
  trk_id_t    res_prev_id_q;
  logic       evc_prev_valid_q;
  trk_id_t    evc_prev_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q     <= 1'b0;
      res_prev_valid_q <= 1'b0;
      res_prev_id_q    <= '0;
      evc_prev_valid_q <= 1'b0;
      evc_prev_id_q    <= '0;
    end else begin
      prev_valid_q     <= 1'b1;
      res_prev_valid_q <= dir_res_valid;
      res_prev_id_q    <= dir_res.trk_id;
      evc_prev_valid_q <= evc_snp_valid;
      evc_prev_id_q    <= evc_snp.trk_id;
    end
  end

  always_ff @(posedge clk) begin
    pend_prev_q <= pend_q;
  end

  for (genvar entry = 0; entry < TRK_ENTRIES; entry++) begin : g_entry
    a_pend_gain_at_result :
    assert property (@(posedge clk) disable iff (!rst_n)
        prev_valid_q && ((pend_q[entry] & ~pend_prev_q[entry]) != '0) |->
        (res_prev_valid_q && (res_prev_id_q == trk_id_t'(entry))) ||
        (evc_prev_valid_q && (evc_prev_id_q == trk_id_t'(entry))));
  end

endmodule

bind wf_snoop wf_snoop_chk #(
    .FWD_Q_DEPTH(FWD_Q_DEPTH)
) u_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .dir_res_valid     (dir_res_valid),
    .dir_res           (dir_res),
    .evc_snp_valid     (evc_snp_valid),
    .evc_snp           (evc_snp),
    .snp_egr_valid     (snp_egr_valid),
    .snp_egr           (snp_egr),
    .fwd_push          (u_issue.fwd_push),
    .fwd_in_ready      (u_issue.fwd_in_ready),
    .fwd_valid         (u_issue.fwd_valid),
    .fwd_count         (u_issue.fwd_count),
    .exp_push          (u_issue.exp_push),
    .exp_in_ready      (u_issue.exp_in_ready),
    .out_push          (u_issue.exp_step),
    .out_in_ready      (u_issue.out_in_ready),
    .evc_push          (u_issue.evc_push),
    .evc_in_ready      (u_issue.evc_in_ready),
    .pend_q            (u_track.pend_q),
    .done_pend_q       (u_track.done_pend_q),
    .snp_trk_done_valid(snp_trk_done_valid),
    .snp_trk_done      (snp_trk_done),
    .snp_evc_done_valid(snp_evc_done_valid),
    .snp_evc_done      (snp_evc_done)
);
