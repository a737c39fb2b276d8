// Write combining: copies a newer write's enabled bytes into the older queued write's slot
module wf_mem_merge
  import wf_pkg::*;
  import wf_mem_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic      merge_push,
    input  merge_op_t merge_op,
    output logic      merge_room,
    output logic      merge_room_two,

    output logic       rd_valid,
    output buf_rd_t    rd,
    input  logic       rd_ready,
    input  buf_rdata_t rdata,

    output logic    wr_valid,
    output buf_wr_t wr,
    input  logic    wr_ready,

    output logic    merge_done_valid,
    output wq_idx_t merge_done_idx
);

  localparam int unsigned MERGE_Q_CNT_W = $clog2(MERGE_Q_DEPTH + 1);

  typedef enum logic [1:0] {
    MG_READ    = 2'd0,
    MG_CAPTURE = 2'd1,
    MG_WRITE   = 2'd2
  } merge_phase_e;

  logic                             op_valid;
  merge_op_t                        op;
  logic                             op_pop;
  logic         [MERGE_Q_CNT_W-1:0] op_count;
  merge_phase_e                     phase_q;
  logic                             beat_q;
  beat_data_t                       data_q;
  logic                             poison_q;
  logic                             rd_fire;
  logic                             wr_fire;

  wf_fifo #(
      .T    (merge_op_t),
      .DEPTH(MERGE_Q_DEPTH)
  ) u_op_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (merge_push),
      .in_data  (merge_op),
      .in_ready (merge_room),
      .out_valid(op_valid),
      .out_data (op),
      .out_ready(op_pop),
      .count    (op_count)
  );

  // Each beat: read the newer slot, hold the data, write the enabled bytes
  assign rd_valid = op_valid && (phase_q == MG_READ);
  assign rd = '{slot: op.src_slot, beat: beat_q};
  assign rd_fire = rd_valid && rd_ready;

  assign wr_valid = (phase_q == MG_WRITE);
  assign wr = '{
          slot: op.dst_slot,
          beat: beat_q,
          be: beat_q ? op.be[BE_W+:BE_W] : op.be[BE_W-1:0],
          poison: poison_q,
          data: data_q
      };
  assign wr_fire = wr_valid && wr_ready;
  assign op_pop = wr_fire && beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= MG_READ;
      beat_q  <= 1'b0;
    end else begin
      unique case (phase_q)
        MG_READ: begin
          if (rd_fire) begin
            phase_q <= MG_CAPTURE;
          end
        end
        MG_CAPTURE: begin
          phase_q <= MG_WRITE;
        end
        MG_WRITE: begin
          if (wr_fire) begin
            phase_q <= MG_READ;
            beat_q  <= !beat_q;
          end
        end
        default: begin
          phase_q <= MG_READ;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (phase_q == MG_CAPTURE) begin
      data_q   <= rdata.data;
      poison_q <= rdata.poison;
    end
  end

  assign merge_done_valid = op_pop;
  assign merge_done_idx   = op.dst_wq;

  // Writes are applied a cycle after acceptance, so acceptance needs room for the op ahead too
  assign merge_room_two   = (op_count <= MERGE_Q_CNT_W'(MERGE_Q_DEPTH - 2));

endmodule
