// Atomics unit assertions: table use, start conditions, result queue and reset
module wf_atomic_chk
  import wf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   trk_atm_alloc_valid,
    input trk_id_t                trk_atm_alloc_id,
    input logic                   atm_trk_room,
    input logic                   trk_atm_start_valid,
    input logic                   atm_trk_start_ready,
    input logic                   atm_trk_done_valid,
    input logic                   atm_buf_rd_valid,
    input logic                   atm_buf_wr_valid,
    input logic    [ATM_ROWS-1:0] row_valid,
    input logic    [ATM_ROWS-1:0] row_operand,
    input logic    [ATM_ROWS-1:0] row_result,
    input trk_id_t                row_trk            [ATM_ROWS],
    input logic    [ATM_ROWS-1:0] start_match,
    input logic    [ATM_ROWS-1:0] operand_match,
    input logic    [ATM_ROWS-1:0] free_match,
    input logic    [ATM_ROWS-1:0] egress_match,
    input logic                   alu_valid,
    input logic                   result_push_ready
);

  logic [ATM_ROWS-1:0] alloc_dup;

  always_comb begin
    for (int i = 0; i < ATM_ROWS; i++) begin
      alloc_dup[i] = row_valid[i] && (row_trk[i] == trk_atm_alloc_id);
    end
  end

  // Quiet in reset
  // The reset check samples rst_n on the clock on purpose
  // verilator lint_off SYNCASYNCNET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !atm_trk_done_valid && !atm_buf_rd_valid && !atm_buf_wr_valid);
  // verilator lint_on SYNCASYNCNET

  // Allocation only with room, never twice for one entry
  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n) trk_atm_alloc_valid |-> atm_trk_room);

  a_alloc_unique :
  assert property (@(posedge clk) disable iff (!rst_n) trk_atm_alloc_valid |-> alloc_dup == '0);

  // A start names one row whose operand is in and whose result is not yet written
  a_start_row :
  assert property (@(posedge clk) disable iff (!rst_n) trk_atm_start_valid |-> $onehot(
      start_match
  ) && ((start_match & row_operand & ~row_result) != '0));

  // Start holds until taken
  a_start_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_atm_start_valid && !atm_trk_start_ready |=> trk_atm_start_valid);

  // Row lookups are unique
  a_rows_unique :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      operand_match
  ) && $onehot0(
      free_match
  ) && $onehot0(
      egress_match
  ));

  // The start credit keeps the result queue from overflowing
  a_result_room :
  assert property (@(posedge clk) disable iff (!rst_n) alu_valid |-> result_push_ready);

endmodule

bind wf_atomic wf_atomic_chk u_wf_atomic_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .trk_atm_alloc_valid(trk_atm_alloc_valid),
    .trk_atm_alloc_id   (trk_atm_alloc.trk_id),
    .atm_trk_room       (atm_trk_room),
    .trk_atm_start_valid(trk_atm_start_valid),
    .atm_trk_start_ready(atm_trk_start_ready),
    .atm_trk_done_valid (atm_trk_done_valid),
    .atm_buf_rd_valid   (atm_buf_rd_valid),
    .atm_buf_wr_valid   (atm_buf_wr_valid),
    .row_valid          (row_valid_q),
    .row_operand        (row_operand_q),
    .row_result         (row_result_q),
    .row_trk            (row_trk_q),
    .start_match        (start_match),
    .operand_match      (operand_match),
    .free_match         (free_match),
    .egress_match       (egress_match),
    .alu_valid          (alu_valid),
    .result_push_ready  (result_push_ready)
);
