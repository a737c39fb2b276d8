// Outbound data responses of the egress.
// Each request reads beat 0 and then beat 1 of its slot, and the beats land in a small flit
// queue that drains one flit per cycle while a DAT credit is held. A read is issued only when
// the queue is sure to have room for its data, so requests follow each other with no bubble.
module wf_egr_dat
  import wf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic         trk_egr_dat_valid,
    input  dat_rsp_req_t trk_egr_dat,
    output logic         egr_trk_dat_ready,
    output logic         egr_trk_dat_sent_valid,
    output trk_id_t      egr_trk_dat_sent_id,

    output logic       egr_buf_rd_valid,
    output buf_rd_t    egr_buf_rd,
    input  logic       buf_egr_rd_ready,
    input  buf_rdata_t buf_egr_rdata,

    input  logic     dat_crd_avail,
    output logic     dat_send,
    output dat_msg_t home_fab_dat
);

  localparam int unsigned PEND_Q_DEPTH = 2;
  localparam int unsigned FLIT_Q_DEPTH = 4;
  localparam int unsigned FLIT_CNT_W = $clog2(FLIT_Q_DEPTH + 1);

  typedef struct packed {
    dat_rsp_req_t req;
    logic         beat;
  } beat_tag_t;

  typedef struct packed {
    beat_tag_t  tag;
    buf_rdata_t rdata;
  } flit_t;

  // Bound checker reads the queue levels
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [$clog2(PEND_Q_DEPTH+1)-1:0] req_count;
  logic                                      flit_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Request queue
  logic                                      head_valid;
  dat_rsp_req_t                              head;
  logic                                      head_pop;

  wf_fifo #(
      .T    (dat_rsp_req_t),
      .DEPTH(PEND_Q_DEPTH)
  ) u_req_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (trk_egr_dat_valid),
      .in_data  (trk_egr_dat),
      .in_ready (egr_trk_dat_ready),
      .out_valid(head_valid),
      .out_data (head),
      .out_ready(head_pop),
      .count    (req_count)
  );

  // Beat reads
  logic                       rd_beat_q;
  logic                       rd_accept;
  logic                       rd_pending_q;
  beat_tag_t                  rd_tag_q;
  logic      [FLIT_CNT_W-1:0] flit_count;
  logic                       flit_room;

  // Count the beat still in the buffer pipeline against the queue as well
  assign flit_room = ({1'b0, flit_count} + (FLIT_CNT_W + 1)'(rd_pending_q)) < (FLIT_CNT_W + 1)'(FLIT_Q_DEPTH);

  assign egr_buf_rd_valid = head_valid && flit_room;
  assign egr_buf_rd.slot = head.slot;
  assign egr_buf_rd.beat = rd_beat_q;
  assign rd_accept = egr_buf_rd_valid && buf_egr_rd_ready;
  assign head_pop = rd_accept && rd_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_beat_q    <= 1'b0;
      rd_pending_q <= 1'b0;
    end else begin
      rd_pending_q <= rd_accept;
      if (rd_accept) begin
        rd_beat_q <= !rd_beat_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_accept) begin
      rd_tag_q.req  <= head;
      rd_tag_q.beat <= rd_beat_q;
    end
  end

  // Flit queue, written the cycle after a read is accepted
  flit_t flit_in;
  flit_t flit_head;
  logic  flit_valid;

  assign flit_in.tag   = rd_tag_q;
  assign flit_in.rdata = buf_egr_rdata;

  wf_fifo #(
      .T    (flit_t),
      .DEPTH(FLIT_Q_DEPTH)
  ) u_flit_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_pending_q),
      .in_data  (flit_in),
      .in_ready (flit_in_ready),
      .out_valid(flit_valid),
      .out_data (flit_head),
      .out_ready(dat_send),
      .count    (flit_count)
  );

  assign dat_send = flit_valid && dat_crd_avail;

  always_comb begin
    home_fab_dat.src      = HOME_ID;
    home_fab_dat.tgt      = flit_head.tag.req.tgt;
    home_fab_dat.opcode   = flit_head.tag.req.opcode;
    home_fab_dat.txn      = flit_head.tag.req.txn;
    home_fab_dat.home_txn = flit_head.tag.req.slot;
    home_fab_dat.beat     = flit_head.tag.beat;
    home_fab_dat.state    = flit_head.tag.req.state;
    home_fab_dat.ack_cnt  = flit_head.tag.req.ack_cnt;
    home_fab_dat.poison   = flit_head.rdata.poison;
    home_fab_dat.be       = '1;
    home_fab_dat.data     = flit_head.rdata.data;
  end

  assign egr_trk_dat_sent_valid = dat_send && flit_head.tag.beat;
  assign egr_trk_dat_sent_id    = flit_head.tag.req.slot;

endmodule
