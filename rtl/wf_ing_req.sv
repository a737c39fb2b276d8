// Request side of the fabric ingress.
// New requests are captured into one queue per class, and resends with a grant into a short queue
// of their own whose head goes to the tracker ahead of the class heads. A new class head is
// admitted while its retry pool has more unclaimed entries than grants it can still make. A Victim
// or coherent head without an entry waits RETRY_HOLD cycles before its RetryAck, and an I/O head
// is retried at once. CreditGrants go round robin to the waiting agents of pools with room and
// fewer than GRANT_CAP grants unspent, ahead of RetryAcks on the retry path. A granted request
// that is refused gives its claimed entry back through the cancel output.
module wf_ing_req
  import wf_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input slice_id_t slice_id,
    input logic      crd_enable,

    input  logic                   fab_home_req_valid,
    input  req_msg_t               fab_home_req,
    output logic     [NUM_CLS-1:0] home_fab_req_crd,

    output logic       home_fab_retry_valid,
    output retry_msg_t home_fab_retry,
    input  logic       fab_home_retry_ready,

    output logic                       ing_trk_req_valid,
    output ing_req_t                   ing_trk_req,
    input  logic      [NUM_RPOOLS-1:0] trk_ing_room,
    input  logic      [NUM_RPOOLS-1:0] trk_ing_admit,
    output logic                       ing_trk_retry_valid,
    output req_pool_e                  ing_trk_retry_rpool,
    output logic                       ing_trk_grant_valid,
    output req_pool_e                  ing_trk_grant_rpool,
    output logic                       ing_trk_cancel_valid,
    output req_pool_e                  ing_trk_cancel_rpool,

    output logic     ing_egr_rsp_valid,
    output rsp_msg_t ing_egr_rsp,
    input  logic     egr_ing_rsp_ready,

    output err_evt_t req_err,
    output logic     req_accept,
    output logic     req_retry,
    output logic     req_grant
);

  localparam int unsigned WAIT_CNT_W = AGENT_TXN_W + 1;
  localparam int unsigned Q_CNT_W = $clog2(REQ_Q_DEPTH + 1);
  localparam int unsigned LANE_W = $clog2(NUM_CACHE_AGENTS);
  localparam int unsigned OUT_Q_DEPTH = 2;
  localparam int unsigned GRANTED_Q_DEPTH = 2;
  localparam int unsigned ACK_WAIT_W = $clog2(RETRY_ACK_WAIT + 1);
  localparam int unsigned HOLD_W = $clog2(RETRY_HOLD + 1);
  localparam int unsigned CAP_W = $clog2(GRANT_CAP + 1);

  typedef struct packed {
    ing_req_t req;
    logic     err_slice;
    logic     err_proto;
    logic     src_ok;
  } req_entry_t;

  typedef logic [NUM_CACHE_AGENTS-1:0] lane_vec_t;
  typedef logic [LANE_W-1:0] lane_t;

  function automatic req_class_e class_of(req_opcode_e opcode);
    case (opcode)
      REQ_VICTIM_CLEAN, REQ_VICTIM_DIRTY: return CLS_VICTIM;
      REQ_IO_READ, REQ_IO_WRITE, REQ_IO_WRITE_PARTIAL: return CLS_IO;
      default: return CLS_COH;
    endcase
  endfunction

  function automatic lane_t lane_index(lane_vec_t onehot);
    lane_t index;
    index = '0;
    for (int unsigned i = 0; i < NUM_CACHE_AGENTS; i++) begin
      if (onehot[i]) begin
        index = index | lane_t'(i);
      end
    end
    return index;
  endfunction

  function automatic req_pool_e rpool_index(logic [NUM_RPOOLS-1:0] onehot);
    logic [$bits(req_pool_e)-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < NUM_RPOOLS; i++) begin
      if (onehot[i]) begin
        index = index | $bits(req_pool_e)'(i);
      end
    end
    return req_pool_e'(index);
  endfunction

  function automatic int unsigned pool_lanes(req_pool_e pool);
    case (pool)
      RPOOL_VICTIM, RPOOL_COH: return NUM_CACHE_AGENTS;
      RPOOL_IO_READ: return NUM_IO_AGENTS;
      default: return 1;
    endcase
  endfunction

  // Port decode
  req_entry_t port_entry;
  req_class_e port_cls;
  logic       port_src_cache;
  logic       port_src_io;
  logic       port_opcode_bad;

  always_comb begin
    port_cls = class_of(fab_home_req.opcode);
    port_src_cache = (fab_home_req.src < AGENT_W'(NUM_CACHE_AGENTS));
    port_src_io = (fab_home_req.src == AGENT_W'(IO_AGENT_BASE)) ||
        (fab_home_req.src == AGENT_W'(IO_AGENT_BASE + 1));
    port_opcode_bad = (fab_home_req.opcode > REQ_IO_WRITE_PARTIAL);

    port_entry.req.msg = fab_home_req;
    port_entry.req.cls = port_cls;
    case (port_cls)
      CLS_VICTIM: port_entry.req.rpool = RPOOL_VICTIM;
      CLS_IO: begin
        if (fab_home_req.opcode == REQ_IO_READ) begin
          port_entry.req.rpool = RPOOL_IO_READ;
        end else begin
          port_entry.req.rpool = fab_home_req.src[0] ? RPOOL_IO1 : RPOOL_IO0;
        end
      end
      default: port_entry.req.rpool = RPOOL_COH;
    endcase
    port_entry.src_ok = (port_cls == CLS_IO) ? port_src_io : port_src_cache;
    port_entry.err_slice = (slice_of(fab_home_req.addr[ADDR_W-1:LINE_OFS_W]) != slice_id);
    port_entry.err_proto = port_opcode_bad || !port_entry.src_ok;
  end

  // Bound checker reads the queue levels and owed credits
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [                  NUM_CLS-1:0] queue_in_ready;
  logic       [                  Q_CNT_W-1:0] queue_count      [NUM_CLS];
  logic       [                  Q_CNT_W-1:0] queue_crd_owed   [NUM_CLS];
  logic       [    $clog2(OUT_Q_DEPTH+1)-1:0] retry_count;
  logic       [    $clog2(OUT_Q_DEPTH+1)-1:0] err_count;
  logic       [$clog2(GRANTED_Q_DEPTH+1)-1:0] granted_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Granted resends
  // A resend that finds this queue full goes to its class queue, which its credit leaves room in
  logic                                       granted_in_ready;
  logic                                       granted_push;
  logic                                       granted_valid;
  logic                                       granted_pop;
  req_entry_t                                 granted_head;

  assign granted_push = fab_home_req_valid && fab_home_req.granted && granted_in_ready;

  wf_fifo #(
      .T    (req_entry_t),
      .DEPTH(GRANTED_Q_DEPTH)
  ) u_granted_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (granted_push),
      .in_data  (port_entry),
      .in_ready (granted_in_ready),
      .out_valid(granted_valid),
      .out_data (granted_head),
      .out_ready(granted_pop),
      .count    (granted_count)
  );

  // Class queues and their credits
  logic       [NUM_CLS-1:0] queue_push;
  logic       [NUM_CLS-1:0] queue_head_valid;
  logic       [NUM_CLS-1:0] queue_pop;
  logic       [        1:0] queue_free       [NUM_CLS];
  req_entry_t               queue_head       [NUM_CLS];

  for (genvar cls = 0; cls < NUM_CLS; cls++) begin : g_cls
    assign queue_push[cls] = fab_home_req_valid && !granted_push && (port_cls == req_class_e'(cls));
    assign queue_free[cls] = {
      queue_pop[cls], granted_pop && (granted_head.req.cls == req_class_e'(cls))
    };

    wf_fifo #(
        .T    (req_entry_t),
        .DEPTH(REQ_Q_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (queue_push[cls]),
        .in_data  (port_entry),
        .in_ready (queue_in_ready[cls]),
        .out_valid(queue_head_valid[cls]),
        .out_data (queue_head[cls]),
        .out_ready(queue_pop[cls]),
        .count    (queue_count[cls])
    );

    wf_ing_crd_ret #(
        .DEPTH(REQ_Q_DEPTH),
        .FREES(2)
    ) u_crd (
        .clk       (clk),
        .rst_n     (rst_n),
        .enable    (crd_enable),
        .entry_free(queue_free[cls]),
        .credit    (home_fab_req_crd[cls]),
        .owed      (queue_crd_owed[cls])
    );
  end

  // Hold before RetryAck
  // Under overload a Victim or coherent head waits here for an entry, so requests take entries as
  // they free instead of each costing a RetryAck, a grant and a resend on the REQ port. The IO
  // queue carries both I/O agents' writes and reads, and a write waiting for its own agent's
  // reserve would hold up the other agent, so an I/O head is not held.
  logic [NUM_CLS-1:0] hold_done;
  logic               coh_waited;
  logic               victim_yields;
  logic [NUM_CLS-1:0] head_takes;
  logic [NUM_CLS-1:0] head_ready;
  logic               coh_first;

  for (genvar cls = 0; cls < NUM_CLS; cls++) begin : g_hold
    if (req_class_e'(cls) == CLS_IO) begin : g_io
      assign hold_done[cls] = 1'b1;
    end else begin : g_count
      logic [HOLD_W-1:0] hold_q;

      assign hold_done[cls] = (hold_q == HOLD_W'(RETRY_HOLD));

      if (req_class_e'(cls) == CLS_COH) begin : g_waited
        assign coh_waited = (hold_q != '0);
      end else begin : g_yield
        assign victim_yields = (hold_q < HOLD_W'(VICTIM_YIELD));
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hold_q <= '0;
        end else if (queue_pop[cls] || !queue_head_valid[cls]) begin
          hold_q <= '0;
        end else if (!hold_done[cls]) begin
          hold_q <= hold_q + 1'b1;
        end
      end
    end

    // Offered to the tracker when it can take an entry, be retried or be refused
    assign head_takes[cls] = queue_head_valid[cls] && !queue_head[cls].err_slice &&
        !queue_head[cls].err_proto &&
        (queue_head[cls].req.msg.granted || trk_ing_admit[queue_head[cls].req.rpool]);
    assign head_ready[cls] = head_takes[cls] || (queue_head_valid[cls] && (hold_done[cls] ||
        queue_head[cls].err_slice || queue_head[cls].err_proto));
  end

  // A coherent head that has waited goes ahead of a Victim head in the first VICTIM_YIELD cycles
  // of its wait. Reads are few per agent and each waits for its data, while a Victim's entry
  // mostly waits for the memory write path, so reads get freed entries first, but a Victim that
  // has waited longer takes its turn again and keeps the write stream going.
  assign coh_first = head_takes[CLS_COH] && coh_waited && victim_yields;

  // Head selection
  // The head takes the tracker port and the error queue, and is the held resend if there is one.
  // The class head alone can be retried, so it can get its RetryAck beside a resend.
  logic       [NUM_CLS-1:0] cls_grant;
  logic                     cls_head_valid;
  logic                     cls_done;
  logic                     head_valid;
  logic                     head_done;
  req_entry_t               cls_head;
  req_entry_t               head;

  wf_rr_arb #(
      .N(NUM_CLS)
  ) u_cls_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (head_ready & ~(NUM_CLS'(coh_first) << CLS_VICTIM)),
      .grant      (cls_grant),
      .grant_valid(cls_head_valid),
      .advance    (cls_done)
  );

  always_comb begin
    cls_head = '0;
    for (int unsigned cls = 0; cls < NUM_CLS; cls++) begin
      if (cls_grant[cls]) begin
        cls_head = cls_head | queue_head[cls];
      end
    end
  end

  assign head_valid  = granted_valid || cls_head_valid;
  assign head        = granted_valid ? granted_head : cls_head;
  assign granted_pop = head_done && granted_valid;
  assign queue_pop   = cls_grant & {NUM_CLS{cls_done}};

  // Waiting and granted counts per agent and pool
  req_pool_e                  head_rpool;
  lane_t                      head_lane;
  req_pool_e                  cls_rpool;
  lane_t                      cls_lane;
  logic                       head_retry_go;
  logic                       head_send;
  logic                       head_cancel;
  logic                       grant_spent;
  req_pool_e                  grant_rpool;
  lane_t                      grant_lane;
  logic                       grant_go;
  lane_vec_t                  grant_nonzero [NUM_RPOOLS];
  lane_vec_t                  lane_grant    [NUM_RPOOLS];
  logic      [NUM_RPOOLS-1:0] wait_any;

  // I/O writes have a pool per agent, I/O reads a lane per agent (agents 16 and 17 differ in bit 0)
  function automatic lane_t lane_of(req_pool_e rpool, lane_t src_low);
    case (rpool)
      RPOOL_IO0, RPOOL_IO1: return '0;
      RPOOL_IO_READ: return lane_t'(src_low[0]);
      default: return src_low;
    endcase
  endfunction

  assign head_rpool = head.req.rpool;
  assign head_lane  = lane_of(head_rpool, head.req.msg.src[LANE_W-1:0]);
  assign cls_rpool  = cls_head.req.rpool;
  assign cls_lane   = lane_of(cls_rpool, cls_head.req.msg.src[LANE_W-1:0]);

  for (genvar pool = 0; pool < NUM_RPOOLS; pool++) begin : g_pool
    localparam int unsigned LANES = pool_lanes(req_pool_e'(pool));
    localparam int unsigned POOL_LANE_W = (LANES > 1) ? $clog2(LANES) : 1;

    logic [LANES-1:0] wait_nz;
    logic [LANES-1:0] grant_nz;

    wf_ing_agent_cnt #(
        .LANES(LANES),
        .CNT_W(WAIT_CNT_W)
    ) u_wait (
        .clk      (clk),
        .rst_n    (rst_n),
        .inc_valid(head_retry_go && (cls_rpool == req_pool_e'(pool))),
        .inc_lane (POOL_LANE_W'(cls_lane)),
        .dec_valid(grant_go && (grant_rpool == req_pool_e'(pool))),
        .dec_lane (POOL_LANE_W'(grant_lane)),
        .nonzero  (wait_nz)
    );

    wf_ing_agent_cnt #(
        .LANES(LANES),
        .CNT_W(WAIT_CNT_W)
    ) u_grant (
        .clk      (clk),
        .rst_n    (rst_n),
        .inc_valid(grant_go && (grant_rpool == req_pool_e'(pool))),
        .inc_lane (POOL_LANE_W'(grant_lane)),
        .dec_valid(grant_spent && (head_rpool == req_pool_e'(pool))),
        .dec_lane (POOL_LANE_W'(head_lane)),
        .nonzero  (grant_nz)
    );

    assign grant_nonzero[pool] = lane_vec_t'(grant_nz);

    if (LANES > 1) begin : g_lane_arb
      logic [LANES-1:0] lane_pick;

      wf_rr_arb #(
          .N(LANES)
      ) u_lane_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (wait_nz),
          .grant      (lane_pick),
          .grant_valid(wait_any[pool]),
          .advance    (grant_go && (grant_rpool == req_pool_e'(pool)))
      );

      assign lane_grant[pool] = lane_vec_t'(lane_pick);
    end else begin : g_single
      assign lane_grant[pool] = lane_vec_t'(wait_nz);
      assign wait_any[pool]   = wait_nz[0];
    end
  end

  // Unspent grants per pool
  // A grant claims its entry until the resend arrives, and the fabric may send new requests
  // ahead of resends, so the cap bounds the entries that can sit claimed and idle
  logic [NUM_RPOOLS-1:0] below_cap;

  for (genvar pool = 0; pool < NUM_RPOOLS; pool++) begin : g_cap
    logic [CAP_W-1:0] unspent_q;
    logic             unspent_inc;
    logic             unspent_dec;

    assign unspent_inc = grant_go && (grant_rpool == req_pool_e'(pool));
    assign unspent_dec = grant_spent && (head_rpool == req_pool_e'(pool));
    assign below_cap[pool] = (unspent_q < CAP_W'(GRANT_CAP));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        unspent_q <= '0;
      end else if (unspent_inc != unspent_dec) begin
        unspent_q <= unspent_inc ? unspent_q + 1'b1 : unspent_q - 1'b1;
      end
    end
  end

  // Grant candidate: a pool with room, waiting agents and fewer grants unspent than its cap
  logic       [NUM_RPOOLS-1:0] pool_grant;
  logic                        pool_grant_valid;
  agent_id_t                   grant_agent;
  req_class_e                  grant_cls;

  wf_rr_arb #(
      .N(NUM_RPOOLS)
  ) u_pool_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (trk_ing_room & wait_any & below_cap),
      .grant      (pool_grant),
      .grant_valid(pool_grant_valid),
      .advance    (grant_go)
  );

  assign grant_rpool = rpool_index(pool_grant);
  assign grant_lane  = lane_index(lane_grant[grant_rpool]);

  always_comb begin
    case (grant_rpool)
      RPOOL_VICTIM: begin
        grant_cls   = CLS_VICTIM;
        grant_agent = AGENT_W'(grant_lane);
      end
      RPOOL_COH: begin
        grant_cls   = CLS_COH;
        grant_agent = AGENT_W'(grant_lane);
      end
      RPOOL_IO0: begin
        grant_cls   = CLS_IO;
        grant_agent = AGENT_W'(IO_AGENT_BASE);
      end
      RPOOL_IO1: begin
        grant_cls   = CLS_IO;
        grant_agent = AGENT_W'(IO_AGENT_BASE + 1);
      end
      default: begin
        grant_cls   = CLS_IO_READ;
        grant_agent = AGENT_W'(IO_AGENT_BASE) + AGENT_W'(grant_lane);
      end
    endcase
  end

  // Admission
  // A head admitted on its own and a grant both claim an entry, and the tracker updates room and
  // admit only for the next cycle, so at most one of them is allowed per cycle and they take
  // turns. A RetryAck and a grant share the retry path, where the grant goes first unless the
  // class head has already waited for RETRY_ACK_WAIT grants.
  logic                  retry_in_ready;
  logic                  err_in_ready;
  logic                  head_fault;
  logic                  head_admit;
  logic                  head_room;
  logic                  cls_retry;
  logic                  head_claims;
  logic                  head_acks;
  logic                  head_wants_slot;
  logic                  grant_wants;
  logic                  grant_over_head;
  logic                  head_slot_go;
  logic                  head_err_go;
  logic                  grant_first_q;
  logic [ACK_WAIT_W-1:0] ack_wait_q;

  assign head_fault = head.err_slice || head.err_proto ||
      (head.req.msg.granted && !grant_nonzero[head_rpool][head_lane]);
  assign head_admit = trk_ing_admit[head_rpool];
  assign head_room = !head_fault && !head.req.msg.granted && head_admit;
  assign cls_retry = cls_head_valid && !cls_head.err_slice && !cls_head.err_proto &&
      !cls_head.req.msg.granted && !trk_ing_admit[cls_rpool];

  assign head_claims = head_valid && head_room;
  assign head_acks = cls_retry && retry_in_ready;
  assign head_wants_slot = head_claims || head_acks;
  assign grant_wants = pool_grant_valid && retry_in_ready;
  assign grant_over_head = head_claims ? grant_first_q : (ack_wait_q != ACK_WAIT_W'(RETRY_ACK_WAIT));
  assign grant_go = grant_wants && (!head_wants_slot || grant_over_head);
  assign head_slot_go = head_wants_slot && (!grant_wants || !grant_over_head);

  assign head_send = head_valid && !head_fault && (head.req.msg.granted || (head_room && head_slot_go));
  assign head_retry_go = head_acks && head_slot_go;
  assign head_err_go = head_valid && head_fault && err_in_ready;
  assign head_done = head_send || head_err_go;
  assign cls_done = (head_done && !granted_valid) || head_retry_go;

  // A refused request spends its grant only if the grant is its own agent's, because a source
  // that may not use the class shares a lane with one that may
  assign head_cancel = head_err_go && head.req.msg.granted && head.src_ok &&
      grant_nonzero[head_rpool][head_lane];
  assign grant_spent = (head_send || head_cancel) && head.req.msg.granted;

  // Turns of the claim and of the retry path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_first_q <= 1'b0;
    end else if (head_claims && grant_wants) begin
      grant_first_q <= !grant_first_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_wait_q <= '0;
    end else if (head_acks) begin
      ack_wait_q <= grant_go ? ack_wait_q + 1'b1 : '0;
    end
  end

  assign ing_trk_req_valid    = head_send;
  assign ing_trk_req          = head.req;
  assign ing_trk_retry_valid  = head_retry_go;
  assign ing_trk_retry_rpool  = cls_rpool;
  assign ing_trk_grant_valid  = grant_go;
  assign ing_trk_grant_rpool  = grant_rpool;
  assign ing_trk_cancel_valid = head_cancel;
  assign ing_trk_cancel_rpool = head_rpool;

  // Retry path
  retry_msg_t retry_msg;

  always_comb begin
    if (grant_go) begin
      retry_msg.opcode = RTY_CREDIT_GRANT;
      retry_msg.tgt    = grant_agent;
      retry_msg.txn    = '0;
      retry_msg.cls    = grant_cls;
    end else begin
      retry_msg.opcode = RTY_RETRY_ACK;
      retry_msg.tgt    = cls_head.req.msg.src;
      retry_msg.txn    = cls_head.req.msg.txn;
      retry_msg.cls    = retry_class_of(cls_rpool);
    end
  end

  wf_fifo #(
      .T    (retry_msg_t),
      .DEPTH(OUT_Q_DEPTH)
  ) u_retry_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (head_retry_go || grant_go),
      .in_data  (retry_msg),
      .in_ready (retry_in_ready),
      .out_valid(home_fab_retry_valid),
      .out_data (home_fab_retry),
      .out_ready(fab_home_retry_ready),
      .count    (retry_count)
  );

  // Error responses for wrong-slice and malformed requests
  rsp_msg_t err_rsp;

  always_comb begin
    err_rsp.src      = HOME_ID;
    err_rsp.tgt      = head.req.msg.src;
    err_rsp.opcode   = RSP_ERR;
    err_rsp.txn      = head.req.msg.txn;
    err_rsp.home_txn = '0;
    err_rsp.state    = GS_I;
    err_rsp.ack_cnt  = '0;
  end

  wf_fifo #(
      .T    (rsp_msg_t),
      .DEPTH(OUT_Q_DEPTH)
  ) u_err_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (head_err_go),
      .in_data  (err_rsp),
      .in_ready (err_in_ready),
      .out_valid(ing_egr_rsp_valid),
      .out_data (ing_egr_rsp),
      .out_ready(egr_ing_rsp_ready),
      .count    (err_count)
  );

  // Events
  always_comb begin
    req_err                = '0;
    req_err.hit[ERR_SLICE] = head_err_go && head.err_slice;
    req_err.hit[ERR_PROTO] = head_err_go && !head.err_slice;
    req_err.line_addr      = head.req.msg.addr[ADDR_W-1:LINE_OFS_W];
    req_err.agent          = head.req.msg.src;
  end

  assign req_accept = head_send;
  assign req_retry  = head_retry_go;
  assign req_grant  = grant_go;

endmodule
