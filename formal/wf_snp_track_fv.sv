// Formal harness for wf_snp_track: one watched tracker entry is done exactly once, when every
// target it snooped has answered, whatever duplicate or stray answers arrive meanwhile
module wf_snp_track_fv
  import wf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        dir_res_valid,
    input dir_result_t dir_res,
    input logic        evc_snp_valid,
    input evict_req_t  evc_snp,

    input logic      ing_snp_rsp_valid,
    input rsp_msg_t  ing_snp_rsp,
    input trk_id_t   ing_datchk_id,
    input agent_id_t ing_datchk_src,
    input logic      ing_datchk_beat,
    input logic      ing_dat_done_valid,
    input dat_done_t ing_dat_done
);

  logic      snp_ing_datchk_ok;
  logic      snp_trk_done_valid;
  snp_done_t snp_trk_done;
  logic      snp_evc_done_valid;
  snp_done_t snp_evc_done;
  err_evt_t  track_rsp_err;
  err_evt_t  track_dat_err;

  wf_snp_track u_track (
      .clk               (clk),
      .rst_n             (rst_n),
      .dir_res_valid     (dir_res_valid),
      .dir_res           (dir_res),
      .evc_snp_valid     (evc_snp_valid),
      .evc_snp           (evc_snp),
      .ing_snp_rsp_valid (ing_snp_rsp_valid),
      .ing_snp_rsp       (ing_snp_rsp),
      .ing_datchk_id     (ing_datchk_id),
      .ing_datchk_src    (ing_datchk_src),
      .ing_datchk_beat   (ing_datchk_beat),
      .snp_ing_datchk_ok (snp_ing_datchk_ok),
      .ing_dat_done_valid(ing_dat_done_valid),
      .ing_dat_done      (ing_dat_done),
      .snp_trk_done_valid(snp_trk_done_valid),
      .snp_trk_done      (snp_trk_done),
      .snp_evc_done_valid(snp_evc_done_valid),
      .snp_evc_done      (snp_evc_done),
      .track_rsp_err     (track_rsp_err),
      .track_dat_err     (track_dat_err)
  );

  // Start in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // Watched entry, picked once by the solver, and its reference record
  trk_id_t watch;

  always_ff @(posedge clk) begin
    watch <= watch;
  end

  agent_vec_t       owed_q;
  logic             nodata_q;
  logic       [3:0] nodata_tgt_q;
  logic             evict_q;
  logic       [1:0] beats_q;
  logic       [3:0] data_src_q;
  logic             due_q;
  logic             due_dirty_q;
  logic             due_evict_q;
  logic             idle;

  assign idle = (owed_q == '0) && !due_q;

  // Loads for the watched entry
  logic       res_load;
  logic       evc_load;
  agent_vec_t res_owed;

  assign res_load = dir_res_valid && (dir_res.trk_id == watch);
  assign evc_load = evc_snp_valid && (evc_snp.trk_id == watch);
  assign res_owed = dir_res.invwb_vec | (dir_res.fwd ? agent_vec_t'(1) << dir_res.fwd_tgt[3:0] : '0);

  // The tracker loads an entry only once its previous answers are all in and reported, never
  // from a result and an eviction at once, and forwards only to caching agents
  m_load_idle :
  assume property (@(posedge clk) !(res_load || evc_load) || idle);
  m_load_one :
  assume property (@(posedge clk)
      !(dir_res_valid && evc_snp_valid && (dir_res.trk_id == evc_snp.trk_id)));
  m_fwd_cache :
  assume property (@(posedge clk) !dir_res.fwd || (dir_res.fwd_tgt < 5'd16));

  // Answers for the watched entry, which may arrive at any time and in any number
  logic             rsp_here;
  logic       [3:0] rsp_lane;
  logic             dat_here;
  logic       [3:0] dat_lane;
  logic       [1:0] dat_beat;
  logic             rsp_counts;
  logic             dat_counts;
  logic       [1:0] beats_next;
  agent_vec_t       answered;
  agent_vec_t       owed_next;

  assign rsp_here = ing_snp_rsp_valid && (ing_snp_rsp.txn[TRK_ID_W-1:0] == watch) &&
      (ing_snp_rsp.src < 5'd16);
  assign rsp_lane = ing_snp_rsp.src[3:0];
  assign dat_here = ing_dat_done_valid && (ing_dat_done.opcode == DAT_SNP_RESP_DATA) &&
      (ing_dat_done.trk_id == watch);
  assign dat_lane = ing_dat_done.src[3:0];
  assign dat_beat = ing_dat_done.beat ? 2'b10 : 2'b01;

  // The sink passes on only snoop data that the data check accepted, so from a caching agent
  m_dat_cache :
  assume property (@(posedge clk) !dat_here || (ing_dat_done.src < 5'd16));

  // A target answers once, with SnpResp or with both beats of SnpRespData, so a SnpResp from a
  // target that is sending data is a second answer. Data counts only from one owed target that
  // was not forwarded a FwdUnique or FwdOnce, since a line has one dirty holder at most.
  assign rsp_counts = rsp_here && owed_q[rsp_lane] &&
      !((beats_q != '0) && (data_src_q == rsp_lane)) && !(dat_here && (dat_lane == rsp_lane));
  assign dat_counts = dat_here && owed_q[dat_lane] && !(nodata_q && (nodata_tgt_q == dat_lane)) &&
      ((beats_q == '0) || (data_src_q == dat_lane));
  assign beats_next = beats_q | (dat_counts ? dat_beat : 2'b00);
  assign answered = (rsp_counts ? agent_vec_t'(1) << rsp_lane : '0) |
      ((dat_counts && (beats_next == 2'b11)) ? agent_vec_t'(1) << dat_lane : '0);
  assign owed_next = owed_q & ~answered;

  // Dones for the watched entry
  logic trk_done_here;
  logic evc_done_here;

  assign trk_done_here = snp_trk_done_valid && (snp_trk_done.trk_id == watch);
  assign evc_done_here = snp_evc_done_valid && (snp_evc_done.trk_id == watch);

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
      due_evict_q  <= 1'b0;
    end else begin
      if (evc_load) begin
        owed_q   <= evc_snp.vec;
        nodata_q <= 1'b0;
        evict_q  <= 1'b1;
        beats_q  <= '0;
      end else if (res_load) begin
        owed_q       <= res_owed;
        nodata_q     <= dir_res.fwd && (dir_res.fwd_opcode != SNP_FWD_SHARED);
        nodata_tgt_q <= dir_res.fwd_tgt[3:0];
        evict_q      <= 1'b0;
        beats_q      <= '0;
      end else begin
        owed_q  <= owed_next;
        beats_q <= beats_next;
        if (dat_counts) begin
          data_src_q <= dat_lane;
        end
      end

      if ((owed_q != '0) && (owed_next == '0) && !(res_load || evc_load)) begin
        due_q       <= 1'b1;
        due_dirty_q <= (beats_next == 2'b11);
        due_evict_q <= evict_q;
      end else if (trk_done_here || evc_done_here) begin
        due_q <= 1'b0;
      end
    end
  end

  // Done exactly once per load, after the last owed answer, on the right port, marked dirty
  // exactly when a whole data answer came in
  a_done_due :
  assert property (@(posedge clk) !(trk_done_here || evc_done_here) || due_q);
  a_done_port :
  assert property (@(posedge clk) !trk_done_here || !due_evict_q);
  a_evc_done_port :
  assert property (@(posedge clk) !evc_done_here || due_evict_q);
  a_done_dirty :
  assert property (@(posedge clk) !trk_done_here || (snp_trk_done.dirty == due_dirty_q));
  a_evc_done_dirty :
  assert property (@(posedge clk) !evc_done_here || (snp_evc_done.dirty == due_dirty_q));

  // A due done waits in the done queue until it leaves, which the round-robin arbiter
  // bounds, so none is lost
  a_due_held :
  assert property (@(posedge clk)
      !due_q || u_track.done_pend_q[watch] || trk_done_here || evc_done_here);

  // The record matches the reference. These also carry the induction.
  agent_vec_t       pend_watch;
  logic       [1:0] beats_watch;
  logic       [3:0] data_src_watch;
  logic             nodata_watch;
  logic       [3:0] fwd_tgt_watch;

  always_comb begin
    pend_watch     = '0;
    beats_watch    = '0;
    data_src_watch = '0;
    nodata_watch   = 1'b0;
    fwd_tgt_watch  = '0;
    for (int unsigned entry = 0; entry < TRK_ENTRIES; entry++) begin
      if (trk_id_t'(entry) == watch) begin
        pend_watch     = u_track.pend_q[entry];
        beats_watch    = u_track.beats_q[entry];
        data_src_watch = u_track.data_src_q[entry];
        nodata_watch   = u_track.fwd_nodata_q[entry];
        fwd_tgt_watch  = u_track.fwd_tgt_q[entry];
      end
    end
  end

  a_owed :
  assert property (@(posedge clk) pend_watch == owed_q);
  a_beats :
  assert property (@(posedge clk) beats_watch == beats_q);
  a_data_src :
  assert property (@(posedge clk) (beats_q == '0) || (data_src_watch == data_src_q));
  a_nodata :
  assert property (@(posedge clk) (owed_q == '0) || (nodata_watch == nodata_q));
  a_nodata_tgt :
  assert property (@(posedge clk) (owed_q == '0) || !nodata_q || (fwd_tgt_watch == nodata_tgt_q));
  a_evict :
  assert property (@(posedge clk) u_track.evict_q[watch] == evict_q);
  a_data_owed :
  assert property (@(posedge clk) (beats_q == '0) || (owed_q[data_src_q] == (beats_q != 2'b11)));
  a_due_empty :
  assert property (@(posedge clk) !due_q || (owed_q == '0));
  a_due_dirty :
  assert property (@(posedge clk) !due_q || (due_dirty_q == (beats_q == 2'b11)));
  a_due_evict :
  assert property (@(posedge clk) !due_q || (due_evict_q == evict_q));
  // Reached: a dirty done after a FwdShared, and a duplicate answer dropped while owed
  c_dirty_done :
  cover property (@(posedge clk) trk_done_here && snp_trk_done.dirty);
  c_duplicate :
  cover property (@(posedge clk) rsp_here && !rsp_counts && (owed_q != '0) && (beats_q == '0));

  a_pend_due :
  assert property (@(posedge clk) !u_track.done_pend_q[watch] || due_q);

endmodule
