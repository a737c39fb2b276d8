// Formal harness for wf_ing_req: admission and retries follow the pool's admit, Victim and coherent
// heads are retried only after their hold, grants follow room and the cap and go ahead of
// RetryAcks for a bounded time, held resends go ahead of new requests, and one watched agent lane
// gets a grant only for a retry and spends only a grant it holds
module wf_ing_req_fv
  import wf_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input slice_id_t slice_id,
    input logic      crd_enable,

    input logic     fab_home_req_valid,
    input req_msg_t fab_home_req,
    input logic     fab_home_retry_ready,
    input logic     egr_ing_rsp_ready,

    input logic [NUM_RPOOLS-1:0] trk_ing_room,
    input logic [NUM_RPOOLS-1:0] trk_ing_admit
);

  localparam int unsigned CNT_W = 10;
  localparam int unsigned LANE_MAX = 1 << AGENT_TXN_W;

  typedef logic [CNT_W-1:0] cnt_t;

  logic       [NUM_CLS-1:0] home_fab_req_crd;
  logic                     home_fab_retry_valid;
  retry_msg_t               home_fab_retry;
  logic                     ing_trk_req_valid;
  ing_req_t                 ing_trk_req;
  logic                     ing_trk_retry_valid;
  req_pool_e                ing_trk_retry_rpool;
  logic                     ing_trk_grant_valid;
  req_pool_e                ing_trk_grant_rpool;
  logic                     ing_trk_cancel_valid;
  req_pool_e                ing_trk_cancel_rpool;
  logic                     ing_egr_rsp_valid;
  rsp_msg_t                 ing_egr_rsp;
  err_evt_t                 req_err;
  logic                     req_accept;
  logic                     req_retry;
  logic                     req_grant;

  wf_ing_req u_req (
      .clk                 (clk),
      .rst_n               (rst_n),
      .slice_id            (slice_id),
      .crd_enable          (crd_enable),
      .fab_home_req_valid  (fab_home_req_valid),
      .fab_home_req        (fab_home_req),
      .home_fab_req_crd    (home_fab_req_crd),
      .home_fab_retry_valid(home_fab_retry_valid),
      .home_fab_retry      (home_fab_retry),
      .fab_home_retry_ready(fab_home_retry_ready),
      .ing_trk_req_valid   (ing_trk_req_valid),
      .ing_trk_req         (ing_trk_req),
      .trk_ing_room        (trk_ing_room),
      .trk_ing_admit       (trk_ing_admit),
      .ing_trk_retry_valid (ing_trk_retry_valid),
      .ing_trk_retry_rpool (ing_trk_retry_rpool),
      .ing_trk_grant_valid (ing_trk_grant_valid),
      .ing_trk_grant_rpool (ing_trk_grant_rpool),
      .ing_trk_cancel_valid(ing_trk_cancel_valid),
      .ing_trk_cancel_rpool(ing_trk_cancel_rpool),
      .ing_egr_rsp_valid   (ing_egr_rsp_valid),
      .ing_egr_rsp         (ing_egr_rsp),
      .egr_ing_rsp_ready   (egr_ing_rsp_ready),
      .req_err             (req_err),
      .req_accept          (req_accept),
      .req_retry           (req_retry),
      .req_grant           (req_grant)
  );

  // Start in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // Lane of an agent in its retry pool
  function automatic logic [3:0] lane_of(req_pool_e rpool, agent_id_t agent);
    case (rpool)
      RPOOL_VICTIM, RPOOL_COH: return agent[3:0];
      RPOOL_IO_READ: return {3'b000, agent[0]};
      default: return '0;
    endcase
  endfunction

  // The queues are cut out of the proof, so each head is any request the port would have queued
  // there: pool and class follow from opcode and source, a source not allowed for its class is
  // marked as a protocol error, and the granted queue holds only resends with their grant
  function automatic logic well_formed(ing_req_t req, logic src_ok, logic err_proto, int cls);
    logic      io_op;
    logic      victim_op;
    req_pool_e rpool;
    logic      ok;
    io_op = (req.msg.opcode == REQ_IO_READ) || (req.msg.opcode == REQ_IO_WRITE) ||
        (req.msg.opcode == REQ_IO_WRITE_PARTIAL);
    victim_op = (req.msg.opcode == REQ_VICTIM_CLEAN) || (req.msg.opcode == REQ_VICTIM_DIRTY);
    if (victim_op) begin
      rpool = RPOOL_VICTIM;
    end else if (req.msg.opcode == REQ_IO_READ) begin
      rpool = RPOOL_IO_READ;
    end else if (io_op) begin
      rpool = req.msg.src[0] ? RPOOL_IO1 : RPOOL_IO0;
    end else begin
      rpool = RPOOL_COH;
    end
    ok = io_op ? ((req.msg.src == AGENT_W'(IO_AGENT_BASE)) ||
                  (req.msg.src == AGENT_W'(IO_AGENT_BASE + 1))) :
        (req.msg.src < AGENT_W'(NUM_CACHE_AGENTS));
    return (int'(req.cls) == cls) &&
        (cls == (victim_op ? int'(CLS_VICTIM) : io_op ? int'(CLS_IO) : int'(CLS_COH))) &&
        (req.rpool == rpool) && (src_ok == ok) &&
        (err_proto == ((req.msg.opcode > REQ_IO_WRITE_PARTIAL) || !ok));
  endfunction

  for (genvar cls = 0; cls < NUM_CLS; cls++) begin : g_head
    always_comb begin
      m_head :
      assume (well_formed(
          u_req.queue_head[cls].req,
          u_req.queue_head[cls].src_ok,
          u_req.queue_head[cls].err_proto,
          cls
      ));
    end
  end

  always_comb begin
    m_granted_head :
    assume (u_req.granted_head.req.msg.granted && (u_req.granted_head.req.cls <= CLS_IO) &&
            well_formed(
        u_req.granted_head.req,
        u_req.granted_head.src_ok,
        u_req.granted_head.err_proto,
        int'(u_req.granted_head.req.cls)
    ));
  end

  // The fabric sends a request only with a credit of its class, which leaves room in the class
  // queue when the granted queue is full
  always_comb begin
    m_credit :
    assume (!fab_home_req_valid || (fab_home_req.granted && u_req.granted_in_ready) ||
            u_req.queue_in_ready[u_req.port_cls]);
  end

  // This cycle's events
  req_pool_e head_rpool;
  logic      head_granted;
  logic      alloc_new;
  logic      alloc_granted;
  logic      retry;
  logic      grant;
  logic      cancel;

  assign head_rpool    = ing_trk_req.rpool;
  assign head_granted  = ing_trk_req.msg.granted;
  assign alloc_new     = ing_trk_req_valid && !head_granted;
  assign alloc_granted = ing_trk_req_valid && head_granted;
  assign retry         = ing_trk_retry_valid;
  assign grant         = ing_trk_grant_valid;
  assign cancel        = ing_trk_cancel_valid;

  // The watched lane, picked once by the solver, and its grants owed and held
  req_pool_e       watch_pool;
  logic      [3:0] watch_lane;
  logic            head_watch;
  logic            retry_watch;
  logic            grant_watch;
  cnt_t            owed_q;
  cnt_t            held_q;
  cnt_t            wait_count;
  cnt_t            grant_count;

  always_ff @(posedge clk) begin
    watch_pool <= watch_pool;
    watch_lane <= watch_lane;
  end

  always_comb begin
    m_watch :
    assume ((watch_pool <= RPOOL_IO_READ) && ((watch_pool <= RPOOL_COH) ||
                                             (watch_lane < ((watch_pool == RPOOL_IO_READ) ? 4'd2 : 4'd1))));
  end

  assign head_watch = (head_rpool == watch_pool) && (lane_of(
      head_rpool, ing_trk_req.msg.src
  ) == watch_lane);
  assign retry_watch = (ing_trk_retry_rpool == watch_pool) && (lane_of(
      ing_trk_retry_rpool, u_req.cls_head.req.msg.src
  ) == watch_lane);
  assign grant_watch = (ing_trk_grant_rpool == watch_pool) && (4'(u_req.grant_lane) == watch_lane);

  always_comb begin
    case (watch_pool)
      RPOOL_VICTIM: begin
        wait_count  = cnt_t'(u_req.g_pool[0].u_wait.count_q[watch_lane]);
        grant_count = cnt_t'(u_req.g_pool[0].u_grant.count_q[watch_lane]);
      end
      RPOOL_COH: begin
        wait_count  = cnt_t'(u_req.g_pool[1].u_wait.count_q[watch_lane]);
        grant_count = cnt_t'(u_req.g_pool[1].u_grant.count_q[watch_lane]);
      end
      RPOOL_IO0: begin
        wait_count  = cnt_t'(u_req.g_pool[2].u_wait.count_q[0]);
        grant_count = cnt_t'(u_req.g_pool[2].u_grant.count_q[0]);
      end
      RPOOL_IO1: begin
        wait_count  = cnt_t'(u_req.g_pool[3].u_wait.count_q[0]);
        grant_count = cnt_t'(u_req.g_pool[3].u_grant.count_q[0]);
      end
      default: begin
        wait_count  = cnt_t'(u_req.g_pool[4].u_wait.count_q[watch_lane[0]]);
        grant_count = cnt_t'(u_req.g_pool[4].u_grant.count_q[watch_lane[0]]);
      end
    endcase
  end

  // Grants sent while the head waits for the retry path with a RetryAck
  localparam int unsigned PASS_W = $clog2(RETRY_ACK_WAIT + 2);

  logic              head_wants_ack;
  logic [PASS_W-1:0] ack_passed_q;

  assign head_wants_ack = u_req.cls_head_valid && !u_req.cls_head.err_slice &&
      !u_req.cls_head.err_proto && !u_req.cls_head.req.msg.granted &&
      !trk_ing_admit[u_req.cls_head.req.rpool];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_passed_q <= '0;
    end else if (retry) begin
      ack_passed_q <= '0;
    end else if (head_wants_ack && grant) begin
      ack_passed_q <= ack_passed_q + 1'b1;
    end
  end

  // An agent has at most 256 transactions, so its retried and granted requests stay below that
  always_comb begin
    m_txn_space : assume (!(retry && retry_watch) || (owed_q + held_q < cnt_t'(LANE_MAX)));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
      held_q <= '0;
    end else begin
      owed_q <= owed_q + cnt_t'(retry && retry_watch) - cnt_t'(grant && grant_watch);
      held_q <= held_q + cnt_t'(grant && grant_watch) -
          cnt_t'((alloc_granted || cancel) && head_watch);
    end
  end

  always_comb begin
    // New requests only on admit, retries only without it, and grants only on room, one new
    // claim a cycle
    a_admit_only : assert (!alloc_new || trk_ing_admit[head_rpool]);
    a_retry_only : assert (!retry || !trk_ing_admit[ing_trk_retry_rpool]);
    a_grant_room : assert (!grant || trk_ing_room[ing_trk_grant_rpool]);
    a_one_claim : assert (!(alloc_new && grant));
    a_one_head : assert (!(ing_trk_req_valid && cancel) && !(alloc_new && retry));
    a_pools :
    assert ((!ing_trk_req_valid || (head_rpool <= RPOOL_IO_READ)) &&
            (!grant || (ing_trk_grant_rpool <= RPOOL_IO_READ)) &&
            (!cancel || (ing_trk_cancel_rpool == u_req.head.req.rpool)) &&
            (!retry || (ing_trk_retry_rpool == u_req.cls_head.req.rpool)));

    // A request sent with its grant is never retried, so none is retried twice
    a_retry_once : assert (!retry || !u_req.cls_head.req.msg.granted);

    // A held resend goes ahead of new requests, and a grant ahead of a RetryAck, which waits for
    // at most RETRY_ACK_WAIT grants
    a_granted_first : assert (!u_req.granted_valid || !alloc_new);
    a_ack_wait : assert (ack_passed_q <= PASS_W'(RETRY_ACK_WAIT));
    a_grant_before_ack :
    assert (!(retry && u_req.pool_grant_valid) || (ack_passed_q == PASS_W'(RETRY_ACK_WAIT)));
    a_ack_wait_count : assert (PASS_W'(u_req.ack_wait_q) == ack_passed_q);

    // The watched lane is granted only for a retry and spends only a grant it holds
    a_grant_owed : assert (!(grant && grant_watch) || (owed_q != '0));
    a_spend_held : assert (!((alloc_granted || cancel) && head_watch) || (held_q != '0));

    // The lane's counters follow the reference. These carry the induction.
    a_wait_count : assert (wait_count == owed_q);
    a_grant_count : assert (grant_count == held_q);
    a_lane_load : assert (owed_q + held_q <= cnt_t'(LANE_MAX));
  end

  // Cycles each class queue has had its head, up to RETRY_HOLD
  localparam int unsigned AGE_W = $clog2(RETRY_HOLD + 1);

  logic [AGE_W-1:0] age_q[NUM_CLS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '{default: '0};
    end else begin
      for (int cls = 0; cls < NUM_CLS; cls++) begin
        if (u_req.queue_pop[cls] || !u_req.queue_head_valid[cls]) begin
          age_q[cls] <= '0;
        end else if (age_q[cls] != AGE_W'(RETRY_HOLD)) begin
          age_q[cls] <= age_q[cls] + 1'b1;
        end
      end
    end
  end

  // What each class head may do: take an entry, or be retried once it has waited out its hold
  // (an I/O head at once), or be refused
  logic [NUM_CLS-1:0] head_claims;
  logic [NUM_CLS-1:0] head_can_go;
  logic               err_go;
  logic               coh_yield;

  for (genvar cls = 0; cls < NUM_CLS; cls++) begin : g_can
    assign head_claims[cls] = u_req.queue_head_valid[cls] && !u_req.queue_head[cls].err_slice &&
        !u_req.queue_head[cls].err_proto && !u_req.queue_head[cls].req.msg.granted &&
        trk_ing_admit[u_req.queue_head[cls].req.rpool];
    assign head_can_go[cls] = u_req.queue_head_valid[cls] && (head_claims[cls] ||
        (cls == int'(CLS_IO)) || (age_q[cls] == AGE_W'(RETRY_HOLD)) ||
        u_req.queue_head[cls].err_slice || u_req.queue_head[cls].err_proto ||
        u_req.queue_head[cls].req.msg.granted);
  end

  assign err_go = (req_err.hit != '0);
  assign coh_yield = head_claims[CLS_COH] && (age_q[CLS_COH] != '0) &&
      (age_q[CLS_VICTIM] < AGE_W'(VICTIM_YIELD));

  // Unspent grants per retry pool, and the lanes' granted counts summed per pool
  localparam int unsigned CAP_CNT_W = 14;

  typedef logic [CAP_CNT_W-1:0] cap_cnt_t;

  cap_cnt_t unspent_q   [NUM_RPOOLS];
  cap_cnt_t lane_grants [NUM_RPOOLS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unspent_q <= '{default: '0};
    end else begin
      for (int pool = 0; pool < NUM_RPOOLS; pool++) begin
        unspent_q[pool] <= unspent_q[pool] +
            cap_cnt_t'(grant && (ing_trk_grant_rpool == req_pool_e'(pool))) -
            cap_cnt_t'(alloc_granted && (head_rpool == req_pool_e'(pool))) -
            cap_cnt_t'(cancel && (ing_trk_cancel_rpool == req_pool_e'(pool)));
      end
    end
  end

  always_comb begin
    lane_grants = '{default: '0};
    for (int lane = 0; lane < NUM_CACHE_AGENTS; lane++) begin
      lane_grants[RPOOL_VICTIM] = lane_grants[RPOOL_VICTIM] +
          cap_cnt_t'(u_req.g_pool[0].u_grant.count_q[lane]);
      lane_grants[RPOOL_COH] = lane_grants[RPOOL_COH] +
          cap_cnt_t'(u_req.g_pool[1].u_grant.count_q[lane]);
    end
    lane_grants[RPOOL_IO0] = cap_cnt_t'(u_req.g_pool[2].u_grant.count_q[0]);
    lane_grants[RPOOL_IO1] = cap_cnt_t'(u_req.g_pool[3].u_grant.count_q[0]);
    lane_grants[RPOOL_IO_READ] = cap_cnt_t'(u_req.g_pool[4].u_grant.count_q[0]) +
        cap_cnt_t'(u_req.g_pool[4].u_grant.count_q[1]);
  end

  always_comb begin
    // A Victim or coherent head is retried only once it has been head for RETRY_HOLD cycles
    a_hold :
    assert (!retry || (u_req.cls_head.req.cls == CLS_IO) ||
            (age_q[u_req.cls_head.req.cls] == AGE_W'(RETRY_HOLD)));

    // A head that can go is never left waiting while the tracker port, the retry path and the
    // error queue are free and no grant takes the cycle. An I/O head always can.
    a_head_served :
    assert (!((head_can_go != '0) && u_req.retry_in_ready && u_req.err_in_ready && !grant) ||
            ing_trk_req_valid || retry || err_go);
    a_io_not_held :
    assert (!(u_req.queue_head_valid[CLS_IO] && u_req.retry_in_ready && u_req.err_in_ready &&
              !grant) || ing_trk_req_valid || retry || err_go);

    // No Victim head takes an entry while a coherent head that has waited could, in the first
    // VICTIM_YIELD cycles of the Victim's wait
    a_yield : assert (!(alloc_new && (ing_trk_req.cls == CLS_VICTIM)) || !coh_yield);

    // A pool at GRANT_CAP unspent grants takes none
    a_grant_cap : assert (!grant || (unspent_q[ing_trk_grant_rpool] < cap_cnt_t'(GRANT_CAP)));

    // The hold and unspent counts follow the reference. These carry the induction.
    a_hold_count :
    assert ((AGE_W'(u_req.g_hold[CLS_VICTIM].g_count.hold_q) == age_q[CLS_VICTIM]) &&
            (AGE_W'(u_req.g_hold[CLS_COH].g_count.hold_q) == age_q[CLS_COH]));
  end

  for (genvar pool = 0; pool < NUM_RPOOLS; pool++) begin : g_cap
    always_comb begin
      a_cap : assert (unspent_q[pool] <= cap_cnt_t'(GRANT_CAP));
      a_unspent_count : assert (cap_cnt_t'(u_req.g_cap[pool].unspent_q) == unspent_q[pool]);
      a_unspent_lanes : assert (lane_grants[pool] == unspent_q[pool]);
    end
  end

  // Reached: a grant to the watched lane spent by its granted request, a RetryAck sent after it
  // waited for grants, a Victim and a coherent head retried after their hold, heads admitted
  // within it, an I/O head retried while a coherent head waits, a Victim head that gives way, and
  // a pool at its cap
  always_comb begin
    c_spent : cover (alloc_granted && head_watch && (held_q == cnt_t'(1)));
    c_ack_waited : cover (retry && u_req.pool_grant_valid);
    c_ack_beside_resend : cover (retry && alloc_granted);
    c_retry_victim_held : cover (retry && (u_req.cls_head.req.cls == CLS_VICTIM));
    c_retry_coh_held : cover (retry && (u_req.cls_head.req.cls == CLS_COH));
    c_admit_in_hold :
    cover (alloc_new && (ing_trk_req.cls == CLS_COH) && (age_q[CLS_COH] > AGE_W'(2)));
    c_io_past_held :
    cover (retry && (u_req.cls_head.req.cls == CLS_IO) && (age_q[CLS_COH] != '0));
    c_yield :
    cover (alloc_new && (ing_trk_req.cls == CLS_COH) && head_claims[CLS_VICTIM] && coh_yield &&
           (age_q[CLS_VICTIM] != '0));
    c_pool_at_cap : cover (unspent_q[RPOOL_IO_READ] == cap_cnt_t'(GRANT_CAP));
  end

endmodule
