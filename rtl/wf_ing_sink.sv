// Inbound RSP and DAT sinks of the fabric ingress.
// Both channels are always drained and each dequeue returns a credit. DAT beats are checked in
// arrival order against the owner of their tracker entry, and anything unexpected is logged and
// dropped. A beat that passes is written into its data buffer slot in any bank that memory read
// data leaves free that cycle, so inbound DAT and R can both write a beat every cycle.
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

    output trk_id_t               ing_datchk_id,
    output agent_id_t             ing_datchk_src,
    output logic                  ing_datchk_beat,
    input  logic                  trk_ing_datchk_ok,
    input  logic      [BEATS-1:0] trk_ing_datchk_beats,
    input  logic                  snp_ing_datchk_ok,

    output trk_id_t    rsp_err_id,
    input  line_addr_t rsp_err_line,
    input  line_addr_t dat_err_line,

    output logic                      ing_buf_wr_valid,
    output buf_wr_t                   ing_buf_wr,
    input  logic                      buf_ing_wr_ready,
    input  logic      [BUF_BANKS-1:0] buf_ing_bank_free,
    output logic                      ing_dat_done_valid,
    output dat_done_t                 ing_dat_done,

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

  // DAT owner check
  // The head of the queue is checked in arrival order. A beat that passes is written at once if
  // its bank is free, and otherwise waits in a small held set, from which any beat whose bank R
  // leaves free is written. Beats of one slot and beat index are written in arrival order.
  localparam int unsigned HELD = 4;

  typedef struct packed {
    buf_wr_t     wr;
    dat_opcode_e opcode;
    agent_id_t   src;
  } held_t;

  logic  [HELD-1:0] held_valid_q;
  held_t            held_q         [HELD];
  logic  [HELD-1:0] held_same_slot;
  logic  [HELD-1:0] held_pick;
  logic  [HELD-1:0] held_keep;
  logic  [HELD-1:0] held_valid_d;
  held_t            held_d         [HELD];

  held_t            head;
  held_t            offer;
  logic             dat_snoop;
  logic             dat_kind_ok;
  logic             dat_check_ok;
  logic             head_wait;
  logic             head_pass;
  logic             head_drop;
  logic             head_free;
  logic             head_write;
  logic             head_hold;
  logic             held_write;
  logic             held_room;
  logic             dat_accept;
  logic             dat_drop;

  assign ing_datchk_id = dat_head.txn[TRK_ID_W-1:0];
  assign ing_datchk_src = dat_head.src;
  assign ing_datchk_beat = dat_head.beat;

  assign dat_snoop = (dat_head.opcode == DAT_SNP_RESP_DATA);
  assign dat_kind_ok = (dat_snoop || (dat_head.opcode == DAT_WR_DATA)) &&
      (dat_head.txn[AGENT_TXN_W-1:TRK_ID_W] == '0);
  assign dat_check_ok = dat_snoop ? snp_ing_datchk_ok : trk_ing_datchk_ok;

  // Snoop data is a whole line, only pulled write data carries byte enables
  always_comb begin
    head.wr.slot   = dat_head.txn[TRK_ID_W-1:0];
    head.wr.beat   = dat_head.beat;
    head.wr.be     = dat_snoop ? '1 : dat_head.be;
    head.wr.poison = dat_head.poison;
    head.wr.data   = dat_head.data;
    head.opcode    = dat_head.opcode;
    head.src       = dat_head.src;
  end

  // The tracker and snoop engine see a held beat only once it is written, so the head waits
  // behind any held beat of its slot that could change its verdict. The other beat of the same
  // message is checked at once. We drop a pulled beat whose index the tracker already holds,
  // held partner or not, because the owner check alone passes a repeat while the pull is open.
  always_comb begin
    head_wait = 1'b0;
    for (int i = 0; i < HELD; i++) begin
      held_same_slot[i] = held_valid_q[i] && (held_q[i].wr.slot == head.wr.slot);
      if (held_same_slot[i]) begin
        if ((held_q[i].wr.beat == head.wr.beat) || (held_q[i].opcode != head.opcode) ||
            (held_q[i].src != head.src)) begin
          head_wait = 1'b1;
        end
      end
    end
  end

  assign head_pass = dat_head_valid && !head_wait && dat_kind_ok && dat_check_ok &&
      (dat_snoop || !trk_ing_datchk_beats[dat_head.beat]);
  assign head_drop = dat_head_valid && !head_wait && !head_pass;

  // Buffer write, oldest held beat first, then the head
  always_comb begin
    held_pick = '0;
    for (int i = 0; i < HELD; i++) begin
      if (held_valid_q[i] && buf_ing_bank_free[{held_q[i].wr.beat, held_q[i].wr.slot[0]}] &&
          (held_pick == '0)) begin
        held_pick[i] = 1'b1;
      end
    end
  end

  assign held_write = (held_pick != '0);
  assign head_free  = buf_ing_bank_free[{head.wr.beat, head.wr.slot[0]}];
  assign head_write = head_pass && head_free && !held_write;

  always_comb begin
    offer = head;
    for (int i = 0; i < HELD; i++) begin
      if (held_pick[i]) begin
        offer = held_q[i];
      end
    end

    ing_buf_wr_valid    = held_write || head_write;
    ing_buf_wr          = offer.wr;
    ing_dat_done        = '0;
    ing_dat_done.trk_id = offer.wr.slot;
    ing_dat_done.beat   = offer.wr.beat;
    ing_dat_done.poison = offer.wr.poison;
    ing_dat_done.opcode = offer.opcode;
    ing_dat_done.src    = offer.src;
  end

  assign dat_accept = ing_buf_wr_valid && buf_ing_wr_ready;
  assign ing_dat_done_valid = dat_accept;

  // Held set, kept in age order. A beat offered but refused stays held, so a refused offer is
  // repeated unchanged the next cycle.
  assign held_keep = held_valid_q & ~(held_pick &{HELD{dat_accept}});
  assign held_room = !held_keep[HELD-1];
  assign head_hold = head_pass && !(head_write && dat_accept) && held_room;

  always_comb begin
    int unsigned fill;
    fill = 0;
    held_valid_d = '0;
    for (int i = 0; i < HELD; i++) begin
      held_d[i] = held_q[i];
    end
    for (int i = 0; i < HELD; i++) begin
      if (held_keep[i]) begin
        held_valid_d[fill] = 1'b1;
        held_d[fill]       = held_q[i];
        fill               = fill + 1;
      end
    end
    if (head_hold) begin
      held_valid_d[fill] = 1'b1;
      held_d[fill]       = head;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= '0;
    end else begin
      held_valid_q <= held_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < HELD; i++) begin
      if (held_valid_d[i]) begin
        held_q[i] <= held_d[i];
      end
    end
  end

  assign dat_drop = head_drop;
  assign dat_pop  = head_drop || (head_write && dat_accept) || head_hold;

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
