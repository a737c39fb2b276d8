// Assertions for the directory pipeline, bound into every wf_dir_pipe

// The checker reads single fields of the stage structs, and its disable conditions sample the
// reset that the pipeline uses asynchronously
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module wf_dir_pipe_chk
  import wf_pkg::*;
#(
    parameter int unsigned WQ_DEPTH = 4,
    parameter int unsigned WQ_CNT_W = 3
) (
    input logic clk,
    input logic rst_n,

    input logic        trk_dir_req_valid,
    input dir_lookup_t trk_dir_req,
    input logic        dir_trk_reissue_valid,
    input trk_id_t     dir_trk_reissue_id,
    input logic        dir_trk_req_ready,
    input logic        trk_dir_cmpl_valid,
    input trk_id_t     trk_dir_cmpl_id,
    input logic        dir_res_valid,
    input dir_result_t dir_res,
    input logic        dir_ing_init_done,

    input logic       [EVC_HELD_CNT_W-1:0] trk_dir_evc_held,
    input trk_id_t                         trk_dir_evc_id,
    input logic                            dir_trk_evc_valid,
    input evict_req_t                      dir_trk_evc,
    input logic                            dir_evc_park_valid,

    input logic        valid_d0,
    input dir_lookup_t lookup_d0,
    input sf_set_t     set_d0,
    input logic        valid_d1,
    input dir_lookup_t lookup_d1,
    input logic        valid_d2,
    input dir_lookup_t lookup_d2,
    input sf_set_t     set_d2,
    input logic        valid_d3,
    input dir_result_t res_d3,
    input logic        park_d3,

    input logic                 wq_push,
    input logic                 wq_drain_valid,
    input logic                 wq_full,
    input logic [ WQ_CNT_W-1:0] wq_count,
    input logic [DIR_BANKS-1:0] ram_wr_bank_en,

    input logic        replay_valid,
    input logic        replay_urgent,
    input logic        replay_take,
    input logic        can_take_d0,
    input logic        wq_look_hit,
    input logic        use_ahead_d2,
    input sf_way_vec_t match_d2,
    input logic        victim_valid_d2,
    input sf_way_t     victim_way_d2,
    input logic        took_way_d2,
    input logic        hit_d2,
    input sf_way_t     way_d2
);

  // Ways taken by committed transactions, rebuilt from the results alone
  logic        [TRK_ENTRIES-1:0] shadow_valid_q;
  sf_set_t     [TRK_ENTRIES-1:0] shadow_set_q;
  sf_way_t     [TRK_ENTRIES-1:0] shadow_way_q;
  // Lookups accepted and not yet committed
  logic        [TRK_ENTRIES-1:0] open_q;
  logic                          res_took_way;
  sf_way_vec_t                   shadow_busy_d2;

  assign res_took_way = dir_res_valid && (dir_res.req_agent < agent_id_t'(NUM_CACHE_AGENTS))
      && ((dir_res.opcode == REQ_READ_SHARED) || (dir_res.opcode == REQ_READ_UNIQUE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q <= '0;
      open_q         <= '0;
    end else begin
      if (trk_dir_cmpl_valid) begin
        shadow_valid_q[trk_dir_cmpl_id] <= 1'b0;
      end
      if (res_took_way) begin
        shadow_valid_q[dir_res.trk_id] <= 1'b1;
        shadow_set_q[dir_res.trk_id]   <= dir_res.set;
        shadow_way_q[dir_res.trk_id]   <= dir_res.way;
      end
      if (dir_res_valid) begin
        open_q[dir_res.trk_id] <= 1'b0;
      end
      if (dir_trk_reissue_valid) begin
        open_q[dir_trk_reissue_id] <= 1'b0;
      end
      if (trk_dir_req_valid && dir_trk_req_ready) begin
        open_q[trk_dir_req.trk_id] <= 1'b1;
      end
    end
  end

  // A way is busy for the lookup in D2 if a result took it by now and no completion freed it
  always_comb begin
    shadow_busy_d2 = '0;
    for (int unsigned entry = 0; entry < TRK_ENTRIES; entry++) begin
      if (shadow_valid_q[entry] && (shadow_set_q[entry] == set_d2)) begin
        shadow_busy_d2[shadow_way_q[entry]] = 1'b1;
      end
    end
    if (res_took_way && (dir_res.set == set_d2)) begin
      shadow_busy_d2[dir_res.way] = 1'b1;
    end
  end

  // Write queue
  a_wq_count :
  assert property (@(posedge clk) disable iff (!rst_n) wq_count <= WQ_CNT_W'(WQ_DEPTH))
  else $error("write queue holds more than %0d rows", WQ_DEPTH);

  a_wq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) wq_push |-> !wq_full || wq_drain_valid)
  else $error("write queue push with no slot free");

  a_wq_stall :
  assert property (@(posedge clk) disable iff (!rst_n) wq_full |-> !valid_d0)
  else $error("lookup entered D0 with the write queue full");

  // Init
  a_no_lookup_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) valid_d0 |-> dir_ing_init_done)
  else $error("lookup entered D0 before the init sweep finished");

  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) dir_trk_req_ready |-> dir_ing_init_done)
  else $error("ready before the init sweep finished");

  a_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n) dir_ing_init_done |=> dir_ing_init_done)
  else $error("init done dropped without a reset");

  // One bank access per cycle
  a_bank_one_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_d0 |-> !ram_wr_bank_en[set_d0[DIR_BANK_W-1:0]])
  else $error("read and write to bank %0d in one cycle", set_d0[DIR_BANK_W-1:0]);

  // Request handshake
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_dir_req_valid && !dir_trk_req_ready |=> trk_dir_req_valid && $stable(
      trk_dir_req
  ))
  else $error("trk_dir_req dropped or changed before it was taken");

  // A replay takes D0 only from no arriving lookup, unless it has waited its limit
  a_replay_yields :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_take |-> replay_valid && (replay_urgent || !trk_dir_req_valid))
  else $error("replay took D0 from an arriving lookup");

  a_replay_escape :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_urgent && can_take_d0 |-> replay_take && !(trk_dir_req_valid && dir_trk_req_ready))
  else $error("urgent replay did not take D0");

  a_d0_unused :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_valid && can_take_d0 && !trk_dir_req_valid |-> replay_take)
  else $error("replay left a free D0 cycle unused");

  // The tracker sends one head per line, so a new lookup's line is not in D1 to D3
  a_line_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_d0 |-> !(valid_d1 && (lookup_d1.line_addr == lookup_d0.line_addr))
      && !(valid_d2 && (lookup_d2.line_addr == lookup_d0.line_addr))
      && !(valid_d3 && (res_d3.line_addr == lookup_d0.line_addr)))
  else $error("line %h entered D0 while already in the pipeline", lookup_d0.line_addr);

  // Each accepted lookup commits exactly once
  a_lookup_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_dir_req_valid && dir_trk_req_ready |-> !open_q[trk_dir_req.trk_id])
  else $error("lookup for entry %0d accepted twice", trk_dir_req.trk_id);

  // A lookup is issued again only while it is open, and then has no result until it is taken
  a_reissue_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_trk_reissue_valid |-> open_q[dir_trk_reissue_id]
      && !(dir_res_valid && (dir_res.trk_id == dir_trk_reissue_id)))
  else $error("entry %0d issued again without an open lookup", dir_trk_reissue_id);

  a_result_once :
  assert property (@(posedge clk) disable iff (!rst_n) dir_res_valid |-> open_q[dir_res.trk_id])
  else $error("result for entry %0d without an open lookup", dir_res.trk_id);

  a_cmpl_after_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_dir_cmpl_valid |-> !open_q[trk_dir_cmpl_id] && !(dir_res_valid && (dir_res.trk_id == trk_dir_cmpl_id)))
  else $error("completion for entry %0d before its result", trk_dir_cmpl_id);

  a_result_not_parked :
  assert property (@(posedge clk) disable iff (!rst_n) dir_res_valid |-> valid_d3 && !park_d3)
  else $error("result from a parked lookup");

  // Tag compare finds a line in one way at most
  a_hit_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) valid_d2 |-> $onehot0(match_d2))
  else $error("line %h matches several ways", lookup_d2.line_addr);

  // A busy way is never the victim
  a_victim_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_d2 && victim_valid_d2 |-> !shadow_busy_d2[victim_way_d2])
  else $error("busy way %0d of set %h chosen as victim", victim_way_d2, set_d2);

  a_alloc_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_d2 && took_way_d2 && !hit_d2 |-> !shadow_busy_d2[way_d2])
  else $error("miss took busy way %0d of set %h", way_d2, set_d2);

  // Result fields
  a_ack_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_res_valid |-> dir_res.ack_cnt == ack_cnt_t'($countones(
      dir_res.inv_vec
  )))
  else $error("ack count %0d for invalidation vector %h", dir_res.ack_cnt, dir_res.inv_vec);

  a_hit_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_res_valid && dir_res.hit |-> dir_res.prev_state != DIR_I)
  else $error("hit on an invalid entry");

  a_res_set :
  assert property (@(posedge clk) disable iff (!rst_n) dir_res_valid |-> dir_res.set == sf_set_of(
      dir_res.line_addr
  ))
  else $error("result set does not match its line");

  // Evictions
  a_evict_with_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_trk_evc_valid |-> dir_res_valid && !dir_res.hit && (dir_trk_evc.line_addr != dir_res.line_addr))
  else $error("eviction without a miss taking its way");

  a_evict_held_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_trk_evc_valid |-> (trk_dir_evc_held != '0) && (dir_trk_evc.trk_id == trk_dir_evc_id))
  else $error("eviction without a held tracker entry");

  a_evict_same_set :
  assert property (@(posedge clk) disable iff (!rst_n) dir_trk_evc_valid |-> sf_set_of(
      dir_trk_evc.line_addr
  ) == dir_res.set)
  else $error("evicted line %h is not of set %h", dir_trk_evc.line_addr, dir_res.set);

  a_evc_park_parks :
  assert property (@(posedge clk) disable iff (!rst_n) dir_evc_park_valid |-> valid_d3 && park_d3)
  else $error("speculative read dropped by a lookup that did not park");

  // Cases the tests must reach
  c_wq_full :
  cover property (@(posedge clk) disable iff (!rst_n) wq_full && trk_dir_req_valid);

  c_queued_copy :
  cover property (@(posedge clk) disable iff (!rst_n) valid_d1 && wq_look_hit && wq_drain_valid);

  c_ahead_merge :
  cover property (@(posedge clk) disable iff (!rst_n) valid_d2 && use_ahead_d2);

  c_replay :
  cover property (@(posedge clk) disable iff (!rst_n) replay_take);

  c_replay_urgent :
  cover property (@(posedge clk) disable iff (!rst_n) replay_take && replay_urgent);

  c_park :
  cover property (@(posedge clk) disable iff (!rst_n) valid_d3 && park_d3);

  c_evict :
  cover property (@(posedge clk) disable iff (!rst_n) dir_trk_evc_valid);

  c_evict_park :
  cover property (@(posedge clk) disable iff (!rst_n) dir_evc_park_valid);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind wf_dir_pipe wf_dir_pipe_chk #(
    .WQ_DEPTH(WQ_DEPTH),
    .WQ_CNT_W(WQ_CNT_W)
) u_dir_pipe_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .trk_dir_req_valid (trk_dir_req_valid),
    .trk_dir_req       (trk_dir_req),
    .dir_trk_reissue_valid(dir_trk_reissue_valid),
    .dir_trk_reissue_id(dir_trk_reissue_id),
    .dir_trk_req_ready (dir_trk_req_ready),
    .trk_dir_cmpl_valid(trk_dir_cmpl_valid),
    .trk_dir_cmpl_id   (trk_dir_cmpl_id),
    .dir_res_valid     (dir_res_valid),
    .dir_res           (dir_res),
    .dir_ing_init_done (dir_ing_init_done),
    .trk_dir_evc_held  (trk_dir_evc_held),
    .trk_dir_evc_id    (trk_dir_evc_id),
    .dir_trk_evc_valid (dir_trk_evc_valid),
    .dir_trk_evc       (dir_trk_evc),
    .dir_evc_park_valid(dir_evc_park_valid),
    .valid_d0          (valid_d0),
    .lookup_d0         (lookup_d0),
    .set_d0            (set_d0),
    .valid_d1          (valid_d1),
    .lookup_d1         (lookup_d1),
    .valid_d2          (valid_d2),
    .lookup_d2         (lookup_d2),
    .set_d2            (set_d2),
    .valid_d3          (valid_d3),
    .res_d3            (res_d3),
    .park_d3           (park_d3),
    .wq_push           (wq_push),
    .wq_drain_valid    (wq_drain_valid),
    .wq_full           (wq_full),
    .wq_count          (wq_count),
    .ram_wr_bank_en    (ram_wr_bank_en),
    .replay_valid      (replay_valid),
    .replay_urgent     (replay_urgent),
    .replay_take       (replay_take),
    .can_take_d0       (can_take_d0),
    .wq_look_hit       (wq_look_hit),
    .use_ahead_d2      (use_ahead_d2),
    .match_d2          (match_d2),
    .victim_valid_d2   (victim_valid_d2),
    .victim_way_d2     (victim_way_d2),
    .took_way_d2       (took_way_d2),
    .hit_d2            (hit_d2),
    .way_d2            (way_d2)
);
