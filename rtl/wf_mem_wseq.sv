// W sequencer: reads each issued write's slot and byte enables, beat by beat in AW order, into
// the W queue, and releases the write-queue entry after the second read. A metadata-only write
// has no slot and gets its single zero-strobe beat without a read. A write whose byte-enable
// copies differ is sent with both beats poisoned and reported once, at its first beat.
module wf_mem_wseq
  import wf_pkg::*;
  import wf_mem_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic     wseq_push,
    input  w_order_t wseq_push_order,
    output wq_idx_t  wseq_wq,
    input  trk_id_t  wseq_slot,
    output logic     wseq_be_read,
    input  line_be_t wseq_be,
    input  logic     wseq_be_bad,
    output logic     wseq_done,

    output logic    be_err_valid,
    output trk_id_t be_err_slot,

    output logic       rd_valid,
    output buf_rd_t    rd,
    input  logic       rd_ready,
    input  buf_rdata_t rdata,

    output logic                   home_axi_wvalid,
    input  logic                   axi_home_wready,
    output logic [ AXI_DATA_W-1:0] home_axi_wdata,
    output logic [ AXI_STRB_W-1:0] home_axi_wstrb,
    output logic                   home_axi_wlast,
    output logic [AXI_WUSER_W-1:0] home_axi_wuser
);

  localparam int unsigned W_CNT_W = $clog2(W_Q_DEPTH + 1);
  localparam int unsigned ORDER_CNT_W = $clog2(PWT_ENTRIES + 1);

  logic                       order_in_ready;
  logic                       order_valid;
  w_order_t                   order_head;
  logic                       order_pop;
  logic     [ORDER_CNT_W-1:0] order_count;
  logic                       beat_q;
  logic                       rd_fire;
  logic                       w_room;
  logic                       meta_push;
  w_beat_t                    meta_beat;
  logic                       inflight_q;
  logic                       inflight_last_q;
  trk_id_t                    inflight_slot_q;
  w_beat_t                    w_in;
  logic                       w_in_ready;
  logic                       w_valid;
  w_beat_t                    w_head;
  logic     [    W_CNT_W-1:0] w_count;

  wf_fifo #(
      .T    (w_order_t),
      .DEPTH(PWT_ENTRIES)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wseq_push),
      .in_data  (wseq_push_order),
      .in_ready (order_in_ready),
      .out_valid(order_valid),
      .out_data (order_head),
      .out_ready(order_pop),
      .count    (order_count)
  );

  assign wseq_wq = order_head.wq;

  // A read goes out only when the W queue has room for its data
  assign w_room = (w_count + W_CNT_W'(inflight_q)) < W_CNT_W'(W_Q_DEPTH);
  assign rd_valid = order_valid && !order_head.meta_only && w_room;
  assign rd = '{slot: wseq_slot, beat: beat_q};
  assign rd_fire = rd_valid && rd_ready;
  assign meta_push = order_valid && order_head.meta_only && w_room && !inflight_q;
  assign order_pop = (rd_fire && beat_q) || meta_push;
  assign wseq_done = rd_fire && beat_q;
  assign meta_beat = '{last: 1'b1, poison: 1'b0, strb: '0, data: '0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q     <= 1'b0;
      inflight_q <= 1'b0;
    end else begin
      if (rd_fire) begin
        beat_q <= !beat_q;
      end
      inflight_q <= rd_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_fire) begin
      inflight_last_q <= beat_q;
      inflight_slot_q <= wseq_slot;
    end
  end

  // The byte enables are read beside the data and arrive with it
  assign wseq_be_read = rd_fire;

  assign w_in = '{
          last: inflight_last_q,
          poison: rdata.poison || wseq_be_bad,
          strb: inflight_last_q ? wseq_be[BE_W+:BE_W] : wseq_be[BE_W-1:0],
          data: rdata.data
      };

  assign be_err_valid = inflight_q && !inflight_last_q && wseq_be_bad;
  assign be_err_slot  = inflight_slot_q;

  wf_fifo #(
      .T    (w_beat_t),
      .DEPTH(W_Q_DEPTH)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (inflight_q || meta_push),
      .in_data  (inflight_q ? w_in : meta_beat),
      .in_ready (w_in_ready),
      .out_valid(w_valid),
      .out_data (w_head),
      .out_ready(axi_home_wready),
      .count    (w_count)
  );

  assign home_axi_wvalid = w_valid;
  assign home_axi_wdata  = w_head.data;
  assign home_axi_wstrb  = w_head.strb;
  assign home_axi_wlast  = w_head.last;
  assign home_axi_wuser  = w_head.poison;

  // Both queues are sized so they cannot overflow; the checker asserts it
  logic unused_ready;
  assign unused_ready = order_in_ready ^ w_in_ready ^ (^order_count);

endmodule
