// Assertions for the eviction engine, bound into every wf_evict

// The checker reads single fields of the requests, and its disable conditions sample the reset
// that the engine uses asynchronously
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module wf_evict_chk
  import wf_pkg::*;
#(
    parameter int unsigned SLOT_W = 4
) (
    input logic clk,
    input logic rst_n,

    input logic       dir_evc_valid,
    input evict_req_t dir_evc,
    input logic       dir_evc_park_valid,

    input logic        [EVC_CNT_W-1:0] evc_dir_free,
    input logic                        evc_dir_done_valid,
    input logic                        snp_evc_done_valid,
    input snp_done_t                   snp_evc_done,
    input logic                        evc_trk_rel_valid,
    input trk_id_t                     evc_trk_rel_id,
    input logic                        evc_mem_hold_valid,
    input logic                        evc_mem_cancel_valid,
    input logic                        evc_mem_wr_valid,
    input mem_wr_req_t                 evc_mem_wr,
    input logic                        mem_evc_wr_ready,

    input logic       [EVICT_SLOTS-1:0][2:0] state_q,
    input logic       [EVICT_SLOTS-1:0]      dirty_q,
    input logic       [EVICT_SLOTS-1:0]      mem_owns_q,
    input trk_id_t    [EVICT_SLOTS-1:0]      trk_id_q,
    input line_addr_t [EVICT_SLOTS-1:0]      line_q,
    input logic       [EVICT_SLOTS-1:0]      active,
    input logic                              wr_valid_q,
    input logic       [     SLOT_W-1:0]      wr_slot_q
);

  localparam logic [2:0] StateFree = 3'd0;
  localparam logic [2:0] StateSnoop = 3'd1;
  localparam logic [2:0] StateWrite = 3'd3;
  localparam logic [2:0] StateLinger = 3'd5;

  logic [EVC_CNT_W-1:0] free_slots;
  logic                 line_in_flight;
  logic                 entry_in_use;
  logic                 done_known;
  logic                 rel_ready;

  always_comb begin
    free_slots     = '0;
    line_in_flight = 1'b0;
    entry_in_use   = 1'b0;
    done_known     = 1'b0;
    rel_ready      = 1'b0;
    for (int unsigned slot = 0; slot < EVICT_SLOTS; slot++) begin
      free_slots += EVC_CNT_W'(state_q[slot] == StateFree);
      if (active[slot] && (line_q[slot] == dir_evc.line_addr)) begin
        line_in_flight = 1'b1;
      end
      if ((state_q[slot] != StateFree) && (trk_id_q[slot] == dir_evc.trk_id)) begin
        entry_in_use = 1'b1;
      end
      if ((state_q[slot] == StateSnoop) && (trk_id_q[slot] == snp_evc_done.trk_id)) begin
        done_known = 1'b1;
      end
      if ((state_q[slot] == StateLinger) && !mem_owns_q[slot] &&
          (trk_id_q[slot] == evc_trk_rel_id)) begin
        rel_ready = 1'b1;
      end
    end
  end

  // Creation
  a_create_room :
  assert property (@(posedge clk) disable iff (!rst_n) dir_evc_valid |-> evc_dir_free != '0)
  else $error("eviction created with no free slot");

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) evc_dir_free == free_slots)
  else $error("free slot count %0d, %0d slots free", evc_dir_free, free_slots);

  a_line_once :
  assert property (@(posedge clk) disable iff (!rst_n) dir_evc_valid |-> !line_in_flight)
  else $error("line %h evicted twice at once", dir_evc.line_addr);

  a_entry_once :
  assert property (@(posedge clk) disable iff (!rst_n) dir_evc_valid |-> !entry_in_use)
  else $error("tracker entry %0d given to two evictions", dir_evc.trk_id);

  a_holders_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_evc_valid |-> (dir_evc.state != DIR_I) && (dir_evc.state != DIR_E || $onehot(
      dir_evc.vec
  )))
  else
    $error("eviction of an entry in state %s with holders %h", dir_evc.state.name(), dir_evc.vec);

  a_create_or_park :
  assert property (@(posedge clk) disable iff (!rst_n) !(dir_evc_valid && dir_evc_park_valid))
  else $error("D3 created an eviction and parked on one in the same cycle");

  a_hold_at_create :
  assert property (@(posedge clk) disable iff (!rst_n) evc_mem_hold_valid == dir_evc_valid);

  // Answers, write-back and release
  a_snoop_done_known :
  assert property (@(posedge clk) disable iff (!rst_n) snp_evc_done_valid |-> done_known)
  else $error("snoop done for entry %0d, which owes no eviction answers", snp_evc_done.trk_id);

  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      evc_mem_wr_valid && !mem_evc_wr_ready |=> evc_mem_wr_valid && $stable(
      evc_mem_wr
  ))
  else $error("eviction write dropped or changed before it was taken");

  a_wr_dirty :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid_q |-> (state_q[wr_slot_q] == StateWrite) && dirty_q[wr_slot_q]
      && (evc_mem_wr.be == '1))
  else $error("write-back offered for a slot with no dirty line");

  a_release_after_free :
  assert property (@(posedge clk) disable iff (!rst_n) evc_trk_rel_valid |-> rel_ready)
  else $error("entry %0d released while the memory interface still owns it", evc_trk_rel_id);

  // Cases the tests must reach
  c_dirty_write :
  cover property (@(posedge clk) disable iff (!rst_n) evc_mem_wr_valid && mem_evc_wr_ready);

  c_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) evc_mem_cancel_valid);

  c_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) evc_dir_free == '0);

  c_done_and_create :
  cover property (@(posedge clk) disable iff (!rst_n) evc_dir_done_valid && dir_evc_valid);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind wf_evict wf_evict_chk #(
    .SLOT_W(SLOT_W)
) u_evict_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .dir_evc_valid       (dir_evc_valid),
    .dir_evc             (dir_evc),
    .dir_evc_park_valid  (dir_evc_park_valid),
    .evc_dir_free        (evc_dir_free),
    .evc_dir_done_valid  (evc_dir_done_valid),
    .snp_evc_done_valid  (snp_evc_done_valid),
    .snp_evc_done        (snp_evc_done),
    .evc_trk_rel_valid   (evc_trk_rel_valid),
    .evc_trk_rel_id      (evc_trk_rel_id),
    .evc_mem_hold_valid  (evc_mem_hold_valid),
    .evc_mem_cancel_valid(evc_mem_cancel_valid),
    .evc_mem_wr_valid    (evc_mem_wr_valid),
    .evc_mem_wr          (evc_mem_wr),
    .mem_evc_wr_ready    (mem_evc_wr_ready),
    .state_q             (state_q),
    .dirty_q             (dirty_q),
    .mem_owns_q          (mem_owns_q),
    .trk_id_q            (trk_id_q),
    .line_q              (line_q),
    .active              (active),
    .wr_valid_q          (wr_valid_q),
    .wr_slot_q           (wr_slot_q)
);
