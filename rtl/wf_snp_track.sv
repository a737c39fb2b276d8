// Snoop response tracking, one record per tracker entry.
// A D3 result loads the entry's mask of targets that owe the home an answer (the forward target
// and every InvWb target), and an eviction loads its entry with the line's holders. SnpResp
// clears its target, SnpRespData clears it once both beats are in, and anything not owed is
// logged and dropped. An emptied mask queues one done, and the dones leave one per cycle, to
// the eviction engine for an eviction's entry and to the tracker otherwise.
module wf_snp_track
  import wf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only the entry, source and beat fields of these messages are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic        dir_res_valid,
    input dir_result_t dir_res,
    input logic        evc_snp_valid,
    input evict_req_t  evc_snp,

    input  logic      ing_snp_rsp_valid,
    input  rsp_msg_t  ing_snp_rsp,
    input  trk_id_t   ing_datchk_id,
    input  agent_id_t ing_datchk_src,
    input  logic      ing_datchk_beat,
    output logic      snp_ing_datchk_ok,
    input  logic      ing_dat_done_valid,
    input  dat_done_t ing_dat_done,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic      snp_trk_done_valid,
    output snp_done_t snp_trk_done,
    output logic      snp_evc_done_valid,
    output snp_done_t snp_evc_done,

    output err_evt_t track_rsp_err,
    output err_evt_t track_dat_err
);

  localparam int unsigned LANE_W = $clog2(NUM_CACHE_AGENTS);

  typedef logic [LANE_W-1:0] lane_t;

  // Per-entry records
  agent_vec_t       pend_q      [TRK_ENTRIES];
  lane_t            fwd_tgt_q   [TRK_ENTRIES];
  logic             fwd_nodata_q[TRK_ENTRIES];
  lane_t            data_src_q  [TRK_ENTRIES];
  logic       [1:0] beats_q     [TRK_ENTRIES];
  trk_vec_t         done_pend_q;
  trk_vec_t         done_set;
  trk_vec_t         dirty_vec;
  trk_vec_t         evict_q;

  // A target may send data unless it was forwarded a FwdUnique or FwdOnce, and only one target
  // of an entry may send data, because a line has at most one dirty holder.
  function automatic logic data_allowed(trk_id_t entry, agent_id_t src);
    lane_t lane;
    lane = src[LANE_W-1:0];
    return (src < AGENT_W'(NUM_CACHE_AGENTS)) && pend_q[entry][lane] &&
        !(fwd_nodata_q[entry] && (fwd_tgt_q[entry] == lane)) &&
        ((beats_q[entry] == '0) || (data_src_q[entry] == lane));
  endfunction

  // A repeated beat fails here, so it never overwrites the held one in the data buffer
  assign snp_ing_datchk_ok = data_allowed(
      ing_datchk_id, ing_datchk_src
  ) && !beats_q[ing_datchk_id][ing_datchk_beat];

  // Inbound snoop data beat
  trk_id_t       dat_entry;
  lane_t         dat_lane;
  logic          dat_snoop;
  logic          dat_ok;
  logic    [1:0] dat_beat;

  assign dat_entry = ing_dat_done.trk_id;
  assign dat_lane = ing_dat_done.src[LANE_W-1:0];
  assign dat_snoop = ing_dat_done_valid && (ing_dat_done.opcode == DAT_SNP_RESP_DATA);
  assign dat_beat = ing_dat_done.beat ? 2'b10 : 2'b01;
  assign dat_ok = dat_snoop && data_allowed(
      dat_entry, ing_dat_done.src
  ) && ((beats_q[dat_entry] & dat_beat) == '0);

  // Inbound clean snoop response
  // A target that has started sending data cannot also answer clean.
  trk_id_t rsp_entry;
  lane_t   rsp_lane;
  logic    rsp_ok;

  assign rsp_entry = ing_snp_rsp.txn[TRK_ID_W-1:0];
  assign rsp_lane = ing_snp_rsp.src[LANE_W-1:0];
  assign rsp_ok = ing_snp_rsp_valid && (ing_snp_rsp.src < AGENT_W'(NUM_CACHE_AGENTS)) &&
      pend_q[rsp_entry][rsp_lane] &&
      !((beats_q[rsp_entry] != '0) && (data_src_q[rsp_entry] == rsp_lane)) &&
      !(dat_snoop && (dat_entry == rsp_entry) && (dat_lane == rsp_lane));

  // Entry updates
  agent_vec_t load_pend;
  logic       load_nodata;

  assign load_pend = dir_res.invwb_vec |
      (dir_res.fwd ? agent_vec_t'(1) << dir_res.fwd_tgt[LANE_W-1:0] : '0);
  assign load_nodata = dir_res.fwd && (dir_res.fwd_opcode != SNP_FWD_SHARED);

  for (genvar entry = 0; entry < TRK_ENTRIES; entry++) begin : g_entry
    logic             load;
    logic             rsp_hit;
    logic             dat_hit;
    logic       [1:0] beats_next;
    logic             dat_clear;
    agent_vec_t       clear_mask;
    agent_vec_t       pend_next;

    logic             evc_load;

    assign evc_load = evc_snp_valid && (evc_snp.trk_id == trk_id_t'(entry));
    assign load = (dir_res_valid && (dir_res.trk_id == trk_id_t'(entry))) || evc_load;
    assign rsp_hit = rsp_ok && (rsp_entry == trk_id_t'(entry));
    assign dat_hit = dat_ok && (dat_entry == trk_id_t'(entry));
    assign beats_next = beats_q[entry] | (dat_hit ? dat_beat : 2'b00);
    assign dat_clear = dat_hit && (beats_next == 2'b11);
    assign clear_mask = (rsp_hit ? agent_vec_t'(1) << rsp_lane : '0) |
        (dat_clear ? agent_vec_t'(1) << dat_lane : '0);
    assign pend_next = pend_q[entry] & ~clear_mask;
    assign done_set[entry] = (rsp_hit || dat_clear) && (pend_next == '0);
    assign dirty_vec[entry] = (beats_q[entry] == 2'b11);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pend_q[entry] <= '0;
      end else if (evc_load) begin
        pend_q[entry] <= evc_snp.vec;
      end else if (load) begin
        pend_q[entry] <= load_pend;
      end else if (rsp_hit || dat_clear) begin
        pend_q[entry] <= pend_next;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beats_q[entry]    <= '0;
        data_src_q[entry] <= '0;
      end else if (load) begin
        beats_q[entry]    <= '0;
        data_src_q[entry] <= '0;
      end else if (dat_hit) begin
        beats_q[entry]    <= beats_next;
        data_src_q[entry] <= dat_lane;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fwd_tgt_q[entry]    <= '0;
        fwd_nodata_q[entry] <= 1'b0;
        evict_q[entry]      <= 1'b0;
      end else if (load) begin
        fwd_tgt_q[entry]    <= dir_res.fwd_tgt[LANE_W-1:0];
        fwd_nodata_q[entry] <= load_nodata && !evc_load;
        evict_q[entry]      <= evc_load;
      end
    end
  end

  // Done queue, one a cycle in round-robin order
  trk_vec_t  done_grant;
  logic      done_any;
  logic      done_valid_q;
  snp_done_t done_q;
  snp_done_t done_pick;
  logic      done_evict;
  logic      done_evict_q;

  wf_rr_arb #(
      .N(TRK_ENTRIES)
  ) u_done_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (done_pend_q),
      .grant      (done_grant),
      .grant_valid(done_any),
      .advance    (done_any)
  );

  always_comb begin
    done_pick.trk_id = '0;
    for (int unsigned i = 0; i < TRK_ENTRIES; i++) begin
      if (done_grant[i]) begin
        done_pick.trk_id = done_pick.trk_id | trk_id_t'(i);
      end
    end
    done_pick.dirty = |(done_grant & dirty_vec);
  end

  assign done_evict = |(done_grant & evict_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_pend_q  <= '0;
      done_valid_q <= 1'b0;
    end else begin
      done_pend_q  <= (done_pend_q & ~done_grant) | done_set;
      done_valid_q <= done_any;
    end
  end

  always_ff @(posedge clk) begin
    if (done_any) begin
      done_q       <= done_pick;
      done_evict_q <= done_evict;
    end
  end

  assign snp_trk_done_valid = done_valid_q && !done_evict_q;
  assign snp_trk_done       = done_q;
  assign snp_evc_done_valid = done_valid_q && done_evict_q;
  assign snp_evc_done       = done_q;

  // Protocol errors
  // A bad response and a bad data beat of one cycle are two errors, so each has its own source.
  logic rsp_bad;
  logic dat_bad;

  assign rsp_bad = ing_snp_rsp_valid && !rsp_ok;
  assign dat_bad = dat_snoop && !dat_ok;

  always_comb begin
    track_rsp_err                = '0;
    track_rsp_err.hit[ERR_PROTO] = rsp_bad;
    track_rsp_err.agent          = ing_snp_rsp.src;
    track_dat_err                = '0;
    track_dat_err.hit[ERR_PROTO] = dat_bad;
    track_dat_err.agent          = ing_dat_done.src;
  end

endmodule
