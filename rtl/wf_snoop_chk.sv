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
    input snp_done_t snp_evc_done,

    input logic      ing_snp_rsp_valid,
    input rsp_msg_t  ing_snp_rsp,
    input logic      ing_dat_done_valid,
    input dat_done_t ing_dat_done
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


  // Answer counting against a reference record per entry. A target answers once, with SnpResp
  // or with both beats of SnpRespData, and anything else is dropped. Only one owed target that
  // was not forwarded a FwdUnique or FwdOnce may send data.
  localparam int unsigned LANE_W = $clog2(NUM_CACHE_AGENTS);

  logic                    ref_rsp_cache;
  logic       [LANE_W-1:0] ref_rsp_lane;
  trk_id_t                 ref_rsp_entry;
  logic                    ref_dat_snoop;
  logic       [LANE_W-1:0] ref_dat_lane;
  logic       [       1:0] ref_dat_beat;
  agent_vec_t              ref_res_owed;

  assign ref_rsp_cache = ing_snp_rsp_valid && (ing_snp_rsp.src < AGENT_W'(NUM_CACHE_AGENTS));
  assign ref_rsp_lane = ing_snp_rsp.src[LANE_W-1:0];
  assign ref_rsp_entry = ing_snp_rsp.txn[TRK_ID_W-1:0];
  assign ref_dat_snoop = ing_dat_done_valid && (ing_dat_done.opcode == DAT_SNP_RESP_DATA) &&
      (ing_dat_done.src < AGENT_W'(NUM_CACHE_AGENTS));
  assign ref_dat_lane = ing_dat_done.src[LANE_W-1:0];
  assign ref_dat_beat = ing_dat_done.beat ? 2'b10 : 2'b01;
  assign ref_res_owed  = dir_res.invwb_vec |
      (dir_res.fwd ? agent_vec_t'(1) << dir_res.fwd_tgt[LANE_W-1:0] : '0);

  for (genvar entry = 0; entry < TRK_ENTRIES; entry++) begin : g_ref
    agent_vec_t              owed_q;
    logic                    nodata_q;
    logic       [LANE_W-1:0] nodata_tgt_q;
    logic                    evict_q;
    logic       [       1:0] beats_q;
    logic       [LANE_W-1:0] data_src_q;
    logic                    due_q;
    logic                    due_dirty_q;
    logic                    res_load;
    logic                    evc_load;
    logic                    rsp_here;
    logic                    dat_here;
    logic                    rsp_counts;
    logic                    dat_counts;
    logic       [       1:0] beats_next;
    agent_vec_t              owed_next;
    logic                    trk_done_here;
    logic                    evc_done_here;

    assign res_load = dir_res_valid && (dir_res.trk_id == trk_id_t'(entry));
    assign evc_load = evc_snp_valid && (evc_snp.trk_id == trk_id_t'(entry));
    assign rsp_here = ref_rsp_cache && (ref_rsp_entry == trk_id_t'(entry));
    assign dat_here = ref_dat_snoop && (ing_dat_done.trk_id == trk_id_t'(entry));
    assign rsp_counts = rsp_here && owed_q[ref_rsp_lane] &&
        !((beats_q != '0) && (data_src_q == ref_rsp_lane)) &&
        !(dat_here && (ref_dat_lane == ref_rsp_lane));
    assign dat_counts = dat_here && owed_q[ref_dat_lane] &&
        !(nodata_q && (nodata_tgt_q == ref_dat_lane)) &&
        ((beats_q == '0) || (data_src_q == ref_dat_lane));
    assign beats_next = beats_q | (dat_counts ? ref_dat_beat : 2'b00);
    assign owed_next = owed_q & ~(rsp_counts ? agent_vec_t'(1) << ref_rsp_lane : '0) &
        ~((dat_counts && (beats_next == 2'b11)) ? agent_vec_t'(1) << ref_dat_lane : '0);
    assign trk_done_here = snp_trk_done_valid && (snp_trk_done.trk_id == trk_id_t'(entry));
    assign evc_done_here = snp_evc_done_valid && (snp_evc_done.trk_id == trk_id_t'(entry));

    // The ingress drops a repeated beat, so none reaches the data buffer
    a_no_repeated_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        dat_here && (beats_q != '0) && (data_src_q == ref_dat_lane) |->
        ((beats_q & ref_dat_beat) == '0));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owed_q       <= '0;
        nodata_q     <= 1'b0;
        nodata_tgt_q <= '0;
        evict_q      <= 1'b0;
        beats_q      <= '0;
        data_src_q   <= '0;
        due_q        <= 1'b0;
        due_dirty_q  <= 1'b0;
      end else begin
        if (evc_load) begin
          owed_q   <= evc_snp.vec;
          nodata_q <= 1'b0;
          evict_q  <= 1'b1;
          beats_q  <= '0;
        end else if (res_load) begin
          owed_q       <= ref_res_owed;
          nodata_q     <= dir_res.fwd && (dir_res.fwd_opcode != SNP_FWD_SHARED);
          nodata_tgt_q <= dir_res.fwd_tgt[LANE_W-1:0];
          evict_q      <= 1'b0;
          beats_q      <= '0;
        end else begin
          owed_q  <= owed_next;
          beats_q <= beats_next;
          if (dat_counts) begin
            data_src_q <= ref_dat_lane;
          end
        end

        if ((owed_q != '0) && (owed_next == '0) && !(res_load || evc_load)) begin
          due_q       <= 1'b1;
          due_dirty_q <= (beats_next == 2'b11);
        end else if (trk_done_here || evc_done_here) begin
          due_q <= 1'b0;
        end
      end
    end

    // Done exactly once per load, after the last owed answer, on the port of its kind, and
    // dirty exactly when a whole data answer came in
    a_ref_owed :
    assert property (@(posedge clk) disable iff (!rst_n) pend_q[entry] == owed_q);
    a_ref_done_due :
    assert property (@(posedge clk) disable iff (!rst_n) trk_done_here || evc_done_here |-> due_q);
    a_ref_done_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_done_here |-> !evict_q && (snp_trk_done.dirty == due_dirty_q));
    a_ref_evc_done_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        evc_done_here |-> evict_q && (snp_evc_done.dirty == due_dirty_q));

    // A due done waits in the done queue until it leaves, so none is lost
    a_ref_due_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        due_q |-> done_pend_q[entry] || trk_done_here || evc_done_here);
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
    .snp_evc_done      (snp_evc_done),
    .ing_snp_rsp_valid (ing_snp_rsp_valid),
    .ing_snp_rsp       (ing_snp_rsp),
    .ing_dat_done_valid(ing_dat_done_valid),
    .ing_dat_done      (ing_dat_done)
);
