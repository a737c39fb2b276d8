// Far atomics: an operand table of 16 rows and a pipeline that runs one operation per cycle.
// A row is taken when the atomic's DATA_PULL goes out. Its WR_DATA beats are caught on their way
// into the data buffer, the operand and compare value go into the row, and the beats are written
// with no byte enabled, so the old line in the slot is kept. On start we read the word's beat from
// the slot, compute in two 32-bit stages and write the new word back with its byte enables. The
// old word stays in the row and replaces the new one when the egress reads the slot for COMP_DATA.
module wf_atomic
  import wf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tracker
    input  logic       trk_atm_alloc_valid,
    input  atm_alloc_t trk_atm_alloc,
    output logic       atm_trk_room,
    input  logic       trk_atm_start_valid,
    input  trk_id_t    trk_atm_start_id,
    output logic       atm_trk_start_ready,
    output logic       atm_trk_done_valid,
    output atm_done_t  atm_trk_done,
    input  logic       trk_atm_cmpl_valid,
    input  trk_id_t    trk_atm_cmpl_id,

    // Inbound beats on their way to the buffer
    input  logic        ing_buf_wr_valid,
    input  buf_wr_t     ing_buf_wr,
    input  dat_opcode_e ing_buf_wr_opcode,
    input  logic        buf_ing_wr_ready,
    output buf_wr_t     atm_buf_ing_wr,

    // Memory interface port, shared with the atomics
    input  logic       mem_buf_rd_valid,
    input  buf_rd_t    mem_buf_rd,
    output logic       buf_mem_rd_ready,
    input  logic       mem_buf_wr_valid,
    input  buf_wr_t    mem_buf_wr,
    output logic       buf_mem_wr_ready,
    output logic       atm_buf_rd_valid,
    output buf_rd_t    atm_buf_rd,
    input  logic       buf_atm_rd_ready,
    input  buf_rdata_t buf_atm_rdata,
    output logic       atm_buf_wr_valid,
    output buf_wr_t    atm_buf_wr,
    input  logic       buf_atm_wr_ready,

    // Egress reads for COMP_DATA
    input  logic       egr_buf_rd_valid,
    input  buf_rd_t    egr_buf_rd,
    input  logic       buf_egr_rd_ready,
    input  buf_rdata_t buf_egr_rdata,
    output buf_rdata_t atm_egr_rdata,

    output err_evt_t atm_ras_err
);

  localparam int unsigned WORD_POS_W = 2;
  localparam int unsigned WORD_BYTES = ATM_WORD_W / 8;
  localparam int unsigned RESULT_Q_DEPTH = 4;
  localparam int unsigned RESULT_CNT_W = $clog2(RESULT_Q_DEPTH + 1);

  typedef logic [ATM_ROW_W-1:0] row_t;
  typedef logic [ATM_ROWS-1:0] row_vec_t;
  typedef logic [WORD_POS_W-1:0] word_pos_t;

  typedef struct packed {
    row_t row;
    trk_id_t slot;
    logic beat;
    word_pos_t pos;
    logic bad;
    logic poison;
  } alu_tag_t;

  typedef struct packed {
    row_t row;
    trk_id_t slot;
    logic beat;
    word_pos_t pos;
    logic bad;
    logic poison;
    atm_word_t word;
  } result_t;

  function automatic row_t row_encode(row_vec_t vec);
    row_t index;
    index = '0;
    for (int i = 0; i < ATM_ROWS; i++) begin
      index = index | (vec[i] ? row_t'(i) : '0);
    end
    return index;
  endfunction

  // Operand table
  row_vec_t                     row_valid_q;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  row_vec_t                     row_operand_q;
  logic                         result_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  row_vec_t                     row_result_q;
  row_vec_t                     row_bad_q;
  row_vec_t                     row_operand_poison_q;
  row_vec_t                     row_old_poison_q;
  trk_id_t                      row_trk_q            [ATM_ROWS];
  logic      [    ATM_OP_W-1:0] row_op_q             [ATM_ROWS];
  logic      [  LINE_OFS_W-1:0] row_offset_q         [ATM_ROWS];
  atm_word_t                    row_operand_data_q   [ATM_ROWS];
  atm_word_t                    row_compare_q        [ATM_ROWS];
  atm_word_t                    row_old_q            [ATM_ROWS];

  // Allocation and free
  row_vec_t                     free_vec;
  row_t                         alloc_row;
  logic                         alloc_bad;
  row_vec_t                     row_set;
  row_vec_t                     free_match;
  row_vec_t                     row_clear;
  logic                         room_q;

  // Operand capture
  row_vec_t                     operand_match;
  logic                         operand_hit;
  logic                         operand_take;
  row_t                         operand_row;

  // Start and read
  row_vec_t                     start_match;
  row_t                         start_row;
  logic                         pipe_room;
  logic                         start_valid;
  buf_rd_t                      start_rd;
  logic                         start_ready;
  logic                         start_fire;
  logic                         read_valid_q;
  row_t                         read_row_q;

  // Compute
  word_pos_t                    read_pos;
  atm_word_t                    old_word;
  logic                         old_poison;
  alu_tag_t                     alu_in_tag;
  logic                         alu_valid;
  atm_word_t                    alu_word;
  alu_tag_t                     alu_tag;

  // Result queue and write
  logic                         result_valid;
  result_t                      result_head;
  logic                         result_ready;
  logic      [RESULT_CNT_W-1:0] result_count;
  buf_wr_t                      result_wr;
  logic                         result_fire;
  logic                         done_valid_q;
  atm_done_t                    done_q;

  // Egress substitution
  row_vec_t                     egress_match;
  logic                         egress_hit_q;
  row_t                         egress_row_q;

  err_evt_t                     err_q;

  // Allocation takes the lowest free row
  assign free_vec  = ~row_valid_q;
  assign alloc_row = row_encode(free_vec & (~free_vec + 1'b1));
  assign alloc_bad = (trk_atm_alloc.op > ATM_OP_W'(ATM_UMAX)) || (trk_atm_alloc.offset[2:0] != '0);
  assign row_set   = (trk_atm_alloc_valid && room_q) ? (row_vec_t'(1) << alloc_row) : '0;

  always_comb begin
    for (int i = 0; i < ATM_ROWS; i++) begin
      free_match[i] = row_valid_q[i] && (row_trk_q[i] == trk_atm_cmpl_id);
    end
  end

  assign row_clear = trk_atm_cmpl_valid ? free_match : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q <= 1'b1;
    end else begin
      room_q <= (((row_valid_q | row_set) & ~row_clear) != '1);
    end
  end

  assign atm_trk_room = room_q;

  // Operand capture from WR_DATA beat 0, both beats masked
  always_comb begin
    for (int i = 0; i < ATM_ROWS; i++) begin
      operand_match[i] = row_valid_q[i] && !row_result_q[i] && (row_trk_q[i] == ing_buf_wr.slot);
    end
  end

  assign operand_hit = ing_buf_wr_valid && (ing_buf_wr_opcode == DAT_WR_DATA) &&
      (operand_match != '0);
  assign operand_take = operand_hit && buf_ing_wr_ready && !ing_buf_wr.beat;
  assign operand_row = row_encode(operand_match);

  always_comb begin
    atm_buf_ing_wr = ing_buf_wr;
    if (operand_hit) begin
      atm_buf_ing_wr.be = '0;
    end
  end

  // Start reads the word's beat. Nothing stalls after the read, so a start needs room in the
  // result queue for every operation already in the pipeline.
  always_comb begin
    for (int i = 0; i < ATM_ROWS; i++) begin
      start_match[i] = row_valid_q[i] && (row_trk_q[i] == trk_atm_start_id);
    end
  end

  assign start_row = row_encode(start_match);
  assign pipe_room = (result_count + RESULT_CNT_W'(read_valid_q) + RESULT_CNT_W'(alu_valid)) <
      RESULT_CNT_W'(RESULT_Q_DEPTH);
  assign start_valid = trk_atm_start_valid && pipe_room;
  assign start_rd = '{slot: trk_atm_start_id, beat: row_offset_q[start_row][LINE_OFS_W-1]};
  assign start_fire = start_valid && start_ready;
  assign atm_trk_start_ready = pipe_room && start_ready;

  wf_atm_buf_port u_buf_port (
      .mem_buf_rd_valid(mem_buf_rd_valid),
      .mem_buf_rd      (mem_buf_rd),
      .buf_mem_rd_ready(buf_mem_rd_ready),
      .mem_buf_wr_valid(mem_buf_wr_valid),
      .mem_buf_wr      (mem_buf_wr),
      .buf_mem_wr_ready(buf_mem_wr_ready),
      .atm_rd_valid    (start_valid),
      .atm_rd          (start_rd),
      .atm_rd_ready    (start_ready),
      .atm_wr_valid    (result_valid),
      .atm_wr          (result_wr),
      .atm_wr_ready    (result_ready),
      .port_rd_valid   (atm_buf_rd_valid),
      .port_rd         (atm_buf_rd),
      .port_rd_ready   (buf_atm_rd_ready),
      .port_wr_valid   (atm_buf_wr_valid),
      .port_wr         (atm_buf_wr),
      .port_wr_ready   (buf_atm_wr_ready)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= start_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (start_fire) begin
      read_row_q <= start_row;
    end
  end

  // Old word from the buffer read
  assign read_pos = row_offset_q[read_row_q][LINE_OFS_W-2-:WORD_POS_W];
  assign old_word = buf_atm_rdata.data[ATM_WORD_W*read_pos+:ATM_WORD_W];
  assign old_poison = buf_atm_rdata.poison;

  assign alu_in_tag = '{
          row: read_row_q,
          slot: row_trk_q[read_row_q],
          beat: row_offset_q[read_row_q][LINE_OFS_W-1],
          pos: read_pos,
          bad: row_bad_q[read_row_q],
          poison: old_poison || row_operand_poison_q[read_row_q]
      };

  wf_atm_alu #(
      .T(alu_tag_t)
  ) u_alu (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (read_valid_q),
      .in_op     (row_op_q[read_row_q]),
      .in_old    (old_word),
      .in_operand(row_operand_data_q[read_row_q]),
      .in_compare(row_compare_q[read_row_q]),
      .in_tag    (alu_in_tag),
      .out_valid (alu_valid),
      .out_word  (alu_word),
      .out_tag   (alu_tag)
  );

  // Result queue
  wf_fifo #(
      .T    (result_t),
      .DEPTH(RESULT_Q_DEPTH)
  ) u_result_q (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(alu_valid),
      .in_data(
      '{
          row: alu_tag.row,
          slot: alu_tag.slot,
          beat: alu_tag.beat,
          pos: alu_tag.pos,
          bad: alu_tag.bad,
          poison: alu_tag.poison,
          word: alu_word
      }
      ),
      .in_ready(result_push_ready),
      .out_valid(result_valid),
      .out_data(result_head),
      .out_ready(result_ready),
      .count(result_count)
  );

  // A malformed atomic writes no byte and leaves the line as it was
  always_comb begin
    result_wr.slot   = result_head.slot;
    result_wr.beat   = result_head.beat;
    result_wr.be     = '0;
    result_wr.poison = result_head.poison;
    result_wr.data   = {(DATA_W / ATM_WORD_W) {result_head.word}};
    if (!result_head.bad) begin
      result_wr.be[WORD_BYTES*result_head.pos+:WORD_BYTES] = '1;
    end
  end

  assign result_fire = result_valid && result_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      done_q       <= '0;
    end else begin
      done_valid_q <= result_fire;
      if (result_fire) begin
        done_q <= '{trk_id: result_head.slot, err: result_head.bad};
      end
    end
  end

  assign atm_trk_done_valid = done_valid_q;
  assign atm_trk_done       = done_q;

  // Row flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q          <= '0;
      row_operand_q        <= '0;
      row_result_q         <= '0;
      row_bad_q            <= '0;
      row_operand_poison_q <= '0;
      row_old_poison_q     <= '0;
    end else begin
      for (int i = 0; i < ATM_ROWS; i++) begin
        if (row_set[i]) begin
          row_valid_q[i]   <= 1'b1;
          row_operand_q[i] <= 1'b0;
          row_result_q[i]  <= 1'b0;
          row_bad_q[i]     <= alloc_bad;
        end else if (row_clear[i]) begin
          row_valid_q[i]   <= 1'b0;
          row_operand_q[i] <= 1'b0;
          row_result_q[i]  <= 1'b0;
          row_bad_q[i]     <= 1'b0;
        end
        if (operand_take && (operand_row == row_t'(i))) begin
          row_operand_q[i]        <= 1'b1;
          row_operand_poison_q[i] <= ing_buf_wr.poison;
        end
        if (read_valid_q && (read_row_q == row_t'(i))) begin
          row_old_poison_q[i] <= old_poison;
        end
        if (result_fire && (result_head.row == row_t'(i))) begin
          row_result_q[i] <= 1'b1;
        end
      end
    end
  end

  // Row payload
  always_ff @(posedge clk) begin
    for (int i = 0; i < ATM_ROWS; i++) begin
      if (row_set[i]) begin
        row_trk_q[i]    <= trk_atm_alloc.trk_id;
        row_op_q[i]     <= trk_atm_alloc.op;
        row_offset_q[i] <= trk_atm_alloc.offset;
      end
      if (operand_take && (operand_row == row_t'(i))) begin
        row_operand_data_q[i] <= ing_buf_wr.data[ATM_WORD_W-1:0];
        row_compare_q[i]      <= ing_buf_wr.data[2*ATM_WORD_W-1:ATM_WORD_W];
      end
      if (read_valid_q && (read_row_q == row_t'(i))) begin
        row_old_q[i] <= old_word;
      end
    end
  end

  // The egress read of the word's beat gets the old word back, with the old word's poison
  always_comb begin
    for (int i = 0; i < ATM_ROWS; i++) begin
      egress_match[i] = row_valid_q[i] && row_result_q[i] && !row_bad_q[i] &&
          (row_trk_q[i] == egr_buf_rd.slot) && (row_offset_q[i][LINE_OFS_W-1] == egr_buf_rd.beat);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_hit_q <= 1'b0;
      egress_row_q <= '0;
    end else begin
      egress_hit_q <= egr_buf_rd_valid && buf_egr_rd_ready && (egress_match != '0);
      if (egr_buf_rd_valid && buf_egr_rd_ready) begin
        egress_row_q <= row_encode(egress_match);
      end
    end
  end

  always_comb begin
    atm_egr_rdata = buf_egr_rdata;
    if (egress_hit_q) begin
      atm_egr_rdata.poison = row_old_poison_q[egress_row_q];
      atm_egr_rdata.data[ATM_WORD_W*row_offset_q[egress_row_q][LINE_OFS_W-2-:WORD_POS_W]+:
          ATM_WORD_W] = row_old_q[egress_row_q];
    end
  end

  // Malformed or misaligned atomics are logged when their row is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
    end else begin
      err_q.hit <= '0;
      if (trk_atm_alloc_valid && room_q && alloc_bad) begin
        err_q.hit[ERR_PROTO] <= 1'b1;
        err_q.line_addr      <= trk_atm_alloc.line_addr;
        err_q.agent          <= trk_atm_alloc.agent;
      end
    end
  end

  assign atm_ras_err = err_q;

endmodule
