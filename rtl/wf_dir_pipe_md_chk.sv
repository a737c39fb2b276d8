// Assertions for the MD directory pipeline, bound into every wf_dir_pipe_md

// The checker reads single fields of the stage structs, and its disable conditions sample the
// reset that the pipeline uses asynchronously
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module wf_dir_pipe_md_chk
  import wf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        trk_dir_req_valid,
    input dir_lookup_t trk_dir_req,
    input logic        dir_trk_reissue_valid,
    input trk_id_t     dir_trk_reissue_id,
    input logic        dir_trk_req_ready,
    input logic        dir_res_valid,
    input dir_result_t dir_res,
    input logic        dir_res_prov,
    input logic        dir_confirm_valid,
    input trk_id_t     dir_confirm_id,
    input logic        dir_ing_init_done,

    input logic        meta_replay_take,
    input dir_lookup_t meta_replay_lookup,
    input logic        replay_valid,
    input logic        replay_urgent,
    input logic        replay_take,
    input logic        can_take,
    input logic        valid_d1,
    input logic        meta_replay_fail_d1,
    input logic        park_reissue_valid,
    input logic        meta_reissue_valid,
    input logic        meta_pend_valid,
    input logic        meta_replay_valid,
    input logic        meta_replay_held,
    input logic        valid_d2,
    input logic        degraded_d2,
    input logic        valid_d3,
    input logic        wait_d3,
    input logic        prov_d3,
    input logic        park_d3,
    input logic        evict_d3,
    input logic        took_way_d3,
    input line_addr_t  evict_line_d3,
    input md_meta_t    evict_meta_d3,
    input dir_result_t res_d3,
    input logic        dir_trk_rd_valid,
    input trk_id_t     dir_trk_rd_id,
    input logic        trk_dir_rd_taken,
    input logic        dir_mem_rd_valid,
    input mem_rd_req_t dir_mem_rd,
    input logic        wb_mem_wr_valid,
    input logic        mem_wb_wr_ready,
    input logic        wb_room,

    input logic [  TRK_ENTRIES-1:0] meta_wait,
    input logic [  TRK_ENTRIES-1:0] meta_asked,
    input logic [MD_WB_ENTRIES-1:0] wb_valid,
    input logic [MD_WB_ENTRIES-1:0] wb_match,
    input logic [MD_HU_ENTRIES-1:0] hu_clear
);

  // Lookups taken from the tracker and not yet committed, and provisional results not yet
  // confirmed or replaced
  logic [TRK_ENTRIES-1:0] open_q;
  logic [TRK_ENTRIES-1:0] prov_open_q;
  logic                   req_take;

  assign req_take = trk_dir_req_valid && dir_trk_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= '0;
      prov_open_q <= '0;
    end else begin
      if (dir_res_valid && !dir_res_prov) begin
        open_q[dir_res.trk_id]      <= 1'b0;
        prov_open_q[dir_res.trk_id] <= 1'b0;
      end
      if (dir_res_valid && dir_res_prov) begin
        prov_open_q[dir_res.trk_id] <= 1'b1;
      end
      if (dir_confirm_valid) begin
        open_q[dir_confirm_id]      <= 1'b0;
        prov_open_q[dir_confirm_id] <= 1'b0;
      end
      if (dir_trk_reissue_valid) begin
        open_q[dir_trk_reissue_id] <= 1'b0;
      end
      if (req_take) begin
        open_q[trk_dir_req.trk_id] <= 1'b1;
      end
    end
  end

  // One result for every lookup the tracker hands over, none for any other
  a_lookup_new :
  assert property (@(posedge clk) disable iff (!rst_n) req_take |-> !open_q[trk_dir_req.trk_id]);

  a_reissue_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_trk_reissue_valid |-> open_q[dir_trk_reissue_id]
      && !(dir_res_valid && (dir_res.trk_id == dir_trk_reissue_id)));

  a_result_open :
  assert property (@(posedge clk) disable iff (!rst_n) dir_res_valid |-> open_q[dir_res.trk_id]);

  // A provisional result decides from I with known holders, snoops nobody, and is followed by
  // exactly one confirmation or one result of its entry
  a_prov_from_i :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_res_valid && dir_res_prov |-> dir_res.prev_state == DIR_I && dir_res.prev_vec == '0
      && !dir_res.hit && !dir_res.holders_unknown && !dir_res.fwd && dir_res.inv_vec == '0
      && dir_res.invwb_vec == '0 && dir_res.mem_data && dir_res.data_rsp
      && (dir_res.opcode inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_IO_READ}));

  a_prov_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_res_valid && dir_res_prov |-> !prov_open_q[dir_res.trk_id]);

  a_confirm_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_confirm_valid |-> prov_open_q[dir_confirm_id] && open_q[dir_confirm_id]
      && !(dir_res_valid && (dir_res.trk_id == dir_confirm_id)));

  // No lookup before the sweep has cleared the array
  a_init_first :
  assert property (@(posedge clk) disable iff (!rst_n) dir_trk_req_ready |-> dir_ing_init_done);

  // A metadata replay belongs to a waiting lookup that the tracker handed over
  a_replay_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      meta_replay_take |-> meta_wait[meta_replay_lookup.trk_id] &&
      open_q[meta_replay_lookup.trk_id]);

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {meta_replay_take, replay_take, req_take}
  ));

  // A parked replay takes D0 only from no arriving lookup or metadata replay, unless it has
  // waited its limit
  a_park_replay_yields :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_take |-> replay_valid && (replay_urgent || (!trk_dir_req_valid && !meta_replay_valid)));

  a_park_replay_escape :
  assert property (@(posedge clk) disable iff (!rst_n) replay_urgent && can_take |-> replay_take);

  // A failed metadata replay is the lookup in D1, and its way back to the tracker is free, so
  // neither it nor a park table drop of the same cycle is lost
  a_replay_fail_in_d1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      meta_replay_fail_d1 |-> valid_d1 && !meta_pend_valid);

  a_reissue_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(park_reissue_valid && meta_reissue_valid));

  // The replay's flop shows exactly a held replay with the way back to the tracker free
  a_replay_shown :
  assert property (@(posedge clk) disable iff (!rst_n)
      meta_replay_valid == (meta_replay_held && !meta_pend_valid && !meta_replay_fail_d1));

  a_reissue_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      meta_pend_valid && park_reissue_valid |=> meta_pend_valid);

  // A waiting lookup neither parks, installs nor evicts
  a_wait_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_d3 && wait_d3 |-> !park_d3 && !took_way_d3 && !evict_d3 && !prov_d3);

  a_prov_no_park :
  assert property (@(posedge clk) disable iff (!rst_n) valid_d3 && prov_d3 |-> !park_d3);

  // The tracker is asked for a read only by a lookup that starts to wait in D3, and a read the
  // tracker took is never repeated as a metadata-only read
  a_early_read_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_trk_rd_valid |-> valid_d3 && (wait_d3 || prov_d3) && (dir_trk_rd_id == res_d3.trk_id));

  a_early_taken_asked :
  assert property (@(posedge clk) disable iff (!rst_n) trk_dir_rd_taken |-> dir_trk_rd_valid);

  a_early_no_meta_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_mem_rd_valid |-> !meta_asked[dir_mem_rd.trk_id]);

  // A broadcast outside a degraded set that leaves its line in I without a data write sends I for
  // the line as it commits, and a line leaves the holders-unknown table only with a commit that
  // leaves its state in the directory cache, the writeback queue or a data write
  logic degraded_d3;

  always_ff @(posedge clk) begin
    if (valid_d2) begin
      degraded_d3 <= degraded_d2;
    end
  end

  a_unknown_writes_i :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_res_valid && dir_res.holders_unknown && !degraded_d3 && (dir_res.next_state == DIR_I)
      && !dir_res.mem_write |-> evict_d3 && (evict_line_d3 == dir_res.line_addr)
      && (evict_meta_d3.state == DIR_I) && (evict_meta_d3.vec == '0));

  a_unknown_clear_recorded :
  assert property (@(posedge clk) disable iff (!rst_n)
      hu_clear != '0 |-> dir_res_valid && (dir_res.hit
      || (took_way_d3 && (dir_res.next_state != DIR_I))
      || (evict_d3 && (evict_line_d3 == dir_res.line_addr)) || dir_res.mem_write
      || (dir_res.holders_unknown && degraded_d3)));

  // Writebacks always find room in the queue and in the memory interface
  a_wb_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) wb_mem_wr_valid |-> mem_wb_wr_ready);

  a_wb_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) wb_mem_wr_valid |-> wb_valid != '1);

  // A line has at most one writeback entry that lookups still take state from
  a_wb_one_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wb_match));

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind wf_dir_pipe_md wf_dir_pipe_md_chk u_wf_dir_pipe_md_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .trk_dir_req_valid (trk_dir_req_valid),
    .trk_dir_req       (trk_dir_req),
    .dir_trk_reissue_valid(dir_trk_reissue_valid),
    .dir_trk_reissue_id(dir_trk_reissue_id),
    .dir_trk_req_ready (dir_trk_req_ready),
    .dir_res_valid     (dir_res_valid),
    .dir_res           (dir_res),
    .dir_res_prov      (dir_res_prov),
    .dir_confirm_valid (dir_confirm_valid),
    .dir_confirm_id    (dir_confirm_id),
    .dir_ing_init_done (dir_ing_init_done),
    .meta_replay_take  (meta_replay_take),
    .meta_replay_lookup(meta_replay_lookup),
    .replay_valid      (replay_valid),
    .replay_urgent     (replay_urgent),
    .replay_take       (replay_take),
    .can_take          (can_take),
    .valid_d1          (valid_d1),
    .meta_replay_fail_d1(meta_replay_fail_d1),
    .park_reissue_valid(park_reissue_valid),
    .meta_reissue_valid(meta_reissue_valid),
    .meta_pend_valid   (u_meta.pend_valid_q),
    .meta_replay_valid (meta_replay_valid),
    .meta_replay_held  (u_meta.replay_valid_q),
    .valid_d2          (valid_d2),
    .degraded_d2       (degraded_d2),
    .valid_d3          (valid_d3),
    .wait_d3           (wait_d3),
    .prov_d3           (prov_d3),
    .park_d3           (park_d3),
    .evict_d3          (evict_d3),
    .took_way_d3       (took_way_d3),
    .evict_line_d3     (evict_line_d3),
    .evict_meta_d3     (evict_meta_d3),
    .res_d3            (res_d3),
    .dir_trk_rd_valid  (dir_trk_rd_valid),
    .dir_trk_rd_id     (dir_trk_rd_id),
    .trk_dir_rd_taken  (trk_dir_rd_taken),
    .dir_mem_rd_valid  (dir_mem_rd_valid),
    .dir_mem_rd        (dir_mem_rd),
    .wb_mem_wr_valid   (wb_mem_wr_valid),
    .mem_wb_wr_ready   (mem_wb_wr_ready),
    .wb_room           (wb_room),
    .meta_wait         (u_meta.wait_q),
    .meta_asked        (u_meta.asked_q),
    .wb_valid          (u_wb.valid_q),
    .wb_match          (u_wb.match),
    .hu_clear          (u_wb.hu_clear)
);
