// Inbound RSP and DAT sinks of the fabric ingress.
// Both channels are always drained, one flit a cycle, and each dequeue returns a credit.
// DAT beats are checked against the owner of their tracker entry before they are written into
// the entry's data buffer slot, and anything unexpected is logged and dropped.
module wf_ing_sink
  import wf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic     fab_home_rsp_valid,
    input  rsp_msg_t fab_home_rsp,
    output logic     home_fab_rsp_crd,
    input  logic     fab_home_dat_valid,
    input  dat_msg_t fab_home_dat,
    output logic     home_fab_dat_crd,

    output logic     ing_trk_rsp_valid,
    output rsp_msg_t ing_trk_rsp,
    output logic     ing_snp_rsp_valid,
    output rsp_msg_t ing_snp_rsp,

    output trk_id_t   ing_datchk_id,
    output agent_id_t ing_datchk_src,
    input  logic      trk_ing_datchk_ok,
    input  logic      snp_ing_datchk_ok,

    output trk_id_t    rsp_err_id,
    input  line_addr_t rsp_err_line,
    input  line_addr_t dat_err_line,

    output logic      ing_buf_wr_valid,
    output buf_wr_t   ing_buf_wr,
    input  logic      buf_ing_wr_ready,
    output logic      ing_dat_done_valid,
    output dat_done_t ing_dat_done,

    output err_evt_t sink_rsp_err,
    output err_evt_t sink_dat_err
);

  localparam int unsigned RSP_CNT_W = $clog2(RSP_IN_DEPTH + 1);
  localparam int unsigned DAT_CNT_W = $clog2(DAT_IN_DEPTH + 1);

  // Bound checker reads the queue levels and owed credits
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     rsp_in_ready;
  logic     [RSP_CNT_W-1:0] rsp_count;
  logic     [RSP_CNT_W-1:0] rsp_crd_owed;
  logic                     dat_in_ready;
  logic     [DAT_CNT_W-1:0] dat_count;
  logic     [DAT_CNT_W-1:0] dat_crd_owed;
  /* verilator lint_on UNUSEDSIGNAL */

  // RSP queue
  logic                     rsp_head_valid;
  rsp_msg_t                 rsp_head;
  logic                     rsp_txn_ok;

  wf_fifo #(
      .T    (rsp_msg_t),
      .DEPTH(RSP_IN_DEPTH)
  ) u_rsp_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fab_home_rsp_valid),
      .in_data  (fab_home_rsp),
      .in_ready (rsp_in_ready),
      .out_valid(rsp_head_valid),
      .out_data (rsp_head),
      .out_ready(1'b1),
      .count    (rsp_count)
  );

  wf_ing_crd_ret #(
      .DEPTH(RSP_IN_DEPTH)
  ) u_rsp_crd (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (1'b1),
      .entry_free(rsp_head_valid),
      .credit    (home_fab_rsp_crd),
      .owed      (rsp_crd_owed)
  );

  // RSP routing by opcode
  assign rsp_txn_ok = (rsp_head.txn[AGENT_TXN_W-1:TRK_ID_W] == '0);
  assign ing_trk_rsp_valid = rsp_head_valid && rsp_txn_ok && (rsp_head.opcode == RSP_COMP_ACK);
  assign ing_trk_rsp = rsp_head;
  assign ing_snp_rsp_valid = rsp_head_valid && rsp_txn_ok && (rsp_head.opcode == RSP_SNP_RESP);
  assign ing_snp_rsp = rsp_head;

  // DAT queue
  // Target, state and ack count of an inbound beat mean nothing at the home
  /* verilator lint_off UNUSEDSIGNAL */
  dat_msg_t dat_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     dat_head_valid;
  logic     dat_pop;

  wf_fifo #(
      .T    (dat_msg_t),
      .DEPTH(DAT_IN_DEPTH)
  ) u_dat_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fab_home_dat_valid),
      .in_data  (fab_home_dat),
      .in_ready (dat_in_ready),
      .out_valid(dat_head_valid),
      .out_data (dat_head),
      .out_ready(dat_pop),
      .count    (dat_count)
  );

  wf_ing_crd_ret #(
      .DEPTH(DAT_IN_DEPTH)
  ) u_dat_crd (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (1'b1),
      .entry_free(dat_pop),
      .credit    (home_fab_dat_crd),
      .owed      (dat_crd_owed)
  );

  // DAT owner check and buffer write
  logic dat_snoop;
  logic dat_kind_ok;
  logic dat_check_ok;
  logic dat_hold_q;
  logic dat_accept;
  logic dat_drop;

  assign ing_datchk_id = dat_head.txn[TRK_ID_W-1:0];
  assign ing_datchk_src = dat_head.src;

  assign dat_snoop = (dat_head.opcode == DAT_SNP_RESP_DATA);
  assign dat_kind_ok = (dat_snoop || (dat_head.opcode == DAT_WR_DATA)) &&
      (dat_head.txn[AGENT_TXN_W-1:TRK_ID_W] == '0);
  assign dat_check_ok = dat_snoop ? snp_ing_datchk_ok : trk_ing_datchk_ok;

  // Once offered to the buffer a beat stays offered, even if its owner moves on meanwhile
  assign ing_buf_wr_valid = dat_head_valid && dat_kind_ok && (dat_check_ok || dat_hold_q);
  assign dat_accept = ing_buf_wr_valid && buf_ing_wr_ready;
  assign dat_drop = dat_head_valid && !ing_buf_wr_valid;
  assign dat_pop = dat_accept || dat_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_hold_q <= 1'b0;
    end else if (ing_buf_wr_valid) begin
      dat_hold_q <= !buf_ing_wr_ready;
    end
  end

  // Snoop data is a whole line, only pulled write data carries byte enables
  always_comb begin
    ing_buf_wr.slot   = dat_head.txn[TRK_ID_W-1:0];
    ing_buf_wr.beat   = dat_head.beat;
    ing_buf_wr.be     = dat_snoop ? '1 : dat_head.be;
    ing_buf_wr.poison = dat_head.poison;
    ing_buf_wr.data   = dat_head.data;
  end

  assign ing_dat_done_valid = dat_accept;

  always_comb begin
    ing_dat_done.trk_id = dat_head.txn[TRK_ID_W-1:0];
    ing_dat_done.opcode = dat_head.opcode;
    ing_dat_done.src    = dat_head.src;
    ing_dat_done.beat   = dat_head.beat;
    ing_dat_done.poison = dat_head.poison;
  end

  // Protocol errors
  // A message whose transaction names a tracker entry is logged with that entry's line. The
  // tracker returns 0 for a free entry, and a transaction beyond the entries has no line either.
  logic rsp_bad;
  logic dat_txn_entry;

  assign rsp_bad       = rsp_head_valid && !ing_trk_rsp_valid && !ing_snp_rsp_valid;
  assign rsp_err_id    = rsp_head.txn[TRK_ID_W-1:0];
  assign dat_txn_entry = (dat_head.txn[AGENT_TXN_W-1:TRK_ID_W] == '0);

  always_comb begin
    sink_rsp_err                = '0;
    sink_rsp_err.hit[ERR_PROTO] = rsp_bad;
    sink_rsp_err.line_addr      = rsp_txn_ok ? rsp_err_line : '0;
    sink_rsp_err.agent          = rsp_head.src;
    sink_dat_err                = '0;
    sink_dat_err.hit[ERR_PROTO] = dat_drop;
    sink_dat_err.line_addr      = dat_txn_entry ? dat_err_line : '0;
    sink_dat_err.agent          = dat_head.src;
  end

endmodule
