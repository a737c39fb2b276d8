// Data buffer assertions: reset, bank exclusivity, write order, arbitration turns, row collisions
module wf_data_buf_chk
  import wf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    mem_buf_wr_valid,
    input buf_wr_t mem_buf_wr,
    input logic    buf_mem_wr_ready,
    input logic    ing_buf_wr_valid,
    input buf_wr_t ing_buf_wr,
    input logic    buf_ing_wr_ready,
    input logic    egr_buf_rd_valid,
    input buf_rd_t egr_buf_rd,
    input logic    buf_egr_rd_ready,
    input logic    mem_buf_rd_valid,
    input buf_rd_t mem_buf_rd,
    input logic    buf_mem_rd_ready,

    input logic                            trk_buf_alloc_valid,
    input trk_id_t                         trk_buf_alloc_id,
    input logic    [TRK_ENTRIES*BEATS-1:0] poison_q,

    input logic                    init_done,
    input logic                    stage_valid,
    input buf_rd_t                 stage_addr,
    input beat_be_t                stage_be,
    input logic     [         3:0] bank_wr_en,
    input logic     [TRK_ID_W-2:0] bank_wr_row[4],
    input logic     [         3:0] bank_rd_en,
    input logic     [TRK_ID_W-2:0] bank_rd_row[4]
);

  logic [1:0] stage_bank;
  logic [1:0] ing_wr_bank;
  logic [1:0] egr_rd_bank;
  logic [1:0] mem_rd_bank;
  logic       mem_wr_fire;
  logic       ing_wr_fire;
  logic       egr_rd_fire;
  logic       mem_rd_fire;
  logic       egr_rd_hit;
  logic       mem_rd_hit;
  logic       ing_same_beat;
  logic [3:0] row_collision;

  assign stage_bank = {stage_addr.beat, stage_addr.slot[0]};
  assign ing_wr_bank = {ing_buf_wr.beat, ing_buf_wr.slot[0]};
  assign egr_rd_bank = {egr_buf_rd.beat, egr_buf_rd.slot[0]};
  assign mem_rd_bank = {mem_buf_rd.beat, mem_buf_rd.slot[0]};
  assign mem_wr_fire = mem_buf_wr_valid && buf_mem_wr_ready;
  assign ing_wr_fire = ing_buf_wr_valid && buf_ing_wr_ready;
  assign egr_rd_fire = egr_buf_rd_valid && buf_egr_rd_ready;
  assign mem_rd_fire = mem_buf_rd_valid && buf_mem_rd_ready;
  assign egr_rd_hit = stage_valid && (egr_buf_rd == stage_addr);
  assign mem_rd_hit = stage_valid && (mem_buf_rd == stage_addr);
  assign ing_same_beat = mem_wr_fire && ing_wr_fire && (mem_buf_wr.slot == ing_buf_wr.slot) &&
      (mem_buf_wr.beat == ing_buf_wr.beat);

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      row_collision[b] = bank_wr_en[b] && bank_rd_en[b] && (bank_wr_row[b] == bank_rd_row[b]);
    end
  end

  // Nothing accepted in reset or during the sweep
  // The reset check samples rst_n on the clock on purpose
  // verilator lint_off SYNCASYNCNET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !buf_mem_wr_ready && !buf_ing_wr_ready && !buf_egr_rd_ready && !buf_mem_rd_ready);
  // verilator lint_on SYNCASYNCNET

  a_init_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |->
      !buf_mem_wr_ready && !buf_ing_wr_ready && !buf_egr_rd_ready && !buf_mem_rd_ready);

  // One write and one read per bank and cycle
  a_write_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && ing_wr_fire |-> stage_bank != ing_wr_bank);

  a_read_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      egr_rd_fire && mem_rd_fire |-> egr_rd_bank != mem_rd_bank);

  // Memory read data is never refused, and inbound DAT only in the bank the stage writes
  a_mem_wr_first :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> buf_mem_wr_ready);

  a_ing_wr_yield :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && ing_buf_wr_valid && !buf_ing_wr_ready |->
      stage_valid && (stage_bank == ing_wr_bank));

  // Writes of one beat land in acceptance order. A later DAT write cannot pass the stage, whose
  // bank it is refused, and one of the same cycle keeps its bytes from the staged write.
  a_stage_after_ing :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      ing_same_beat
  ) |-> (stage_be & $past(
      ing_buf_wr.be
  )) == '0);

  cover property (@(posedge clk) disable iff (!rst_n) ing_same_beat);

  // No read is taken of the beat in the stage, whose bank still holds the old bytes
  a_no_stale_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(egr_rd_fire && egr_rd_hit) && !(mem_rd_fire && mem_rd_hit));

  // A read client refused in a bank wins that bank the next cycle, unless the stage holds its beat
  a_egr_rd_turn :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      egr_buf_rd_valid && !buf_egr_rd_ready && init_done && !egr_rd_hit
  ) && egr_buf_rd_valid && !egr_rd_hit && (egr_rd_bank == $past(
      egr_rd_bank
  )) |-> buf_egr_rd_ready);

  a_mem_rd_turn :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      mem_buf_rd_valid && !buf_mem_rd_ready && init_done && !mem_rd_hit
  ) && mem_buf_rd_valid && !mem_rd_hit && (mem_rd_bank == $past(
      mem_rd_bank
  )) |-> buf_mem_rd_ready);

  cover property (@(posedge clk) disable iff (!rst_n) egr_buf_rd_valid && egr_rd_hit);

  cover property (@(posedge clk) disable iff (!rst_n) mem_buf_rd_valid && mem_rd_hit);

  // An allocated slot starts clean unless a write lands on it in the same cycle
  logic    alloc_check_q;
  trk_id_t alloc_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_check_q <= 1'b0;
      alloc_slot_q  <= '0;
    end else begin
      alloc_check_q <= trk_buf_alloc_valid &&
          !(mem_wr_fire && (mem_buf_wr.slot == trk_buf_alloc_id)) &&
          !(ing_wr_fire && (ing_buf_wr.slot == trk_buf_alloc_id));
      alloc_slot_q <= trk_buf_alloc_id;
    end
  end

  a_alloc_clears_poison :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_check_q |-> poison_q[{alloc_slot_q, 1'b0}+:BEATS] == '0);

  // Clients never read a row in the cycle it is written, whose result the RAM leaves open
  a_no_row_collision :
  assert property (@(posedge clk) disable iff (!rst_n) row_collision == '0);

  logic unused_chk;
  assign unused_chk = (^mem_buf_wr) ^ (^ing_buf_wr) ^ (^egr_buf_rd) ^ (^mem_buf_rd);

endmodule

bind wf_data_buf wf_data_buf_chk u_wf_data_buf_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .mem_buf_wr_valid   (mem_buf_wr_valid),
    .mem_buf_wr         (mem_buf_wr),
    .buf_mem_wr_ready   (buf_mem_wr_ready),
    .ing_buf_wr_valid   (ing_buf_wr_valid),
    .ing_buf_wr         (ing_buf_wr),
    .buf_ing_wr_ready   (buf_ing_wr_ready),
    .egr_buf_rd_valid   (egr_buf_rd_valid),
    .egr_buf_rd         (egr_buf_rd),
    .buf_egr_rd_ready   (buf_egr_rd_ready),
    .mem_buf_rd_valid   (mem_buf_rd_valid),
    .mem_buf_rd         (mem_buf_rd),
    .buf_mem_rd_ready   (buf_mem_rd_ready),
    .trk_buf_alloc_valid(trk_buf_alloc_valid),
    .trk_buf_alloc_id   (trk_buf_alloc_id),
    .poison_q           (poison_q),
    .init_done          (init_done_q),
    .stage_valid        (stage_valid_q),
    .stage_addr         (stage_q.addr),
    .stage_be           (stage_q.be),
    .bank_wr_en         (bank_wr_en),
    .bank_wr_row        (bank_wr_row),
    .bank_rd_en         (bank_rd_en),
    .bank_rd_row        (bank_rd_row)
);
