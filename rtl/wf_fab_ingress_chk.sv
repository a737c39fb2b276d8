// Assertions for the fabric ingress
// The checker reads only the fields it checks, and its disable iff samples the asynchronous
// reset on the clock
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module wf_fab_ingress_chk
  import wf_pkg::*;
#(
    localparam int unsigned Q_CNT_W = $clog2(REQ_Q_DEPTH + 1),
    localparam int unsigned RSP_CNT_W = $clog2(RSP_IN_DEPTH + 1),
    localparam int unsigned DAT_CNT_W = $clog2(DAT_IN_DEPTH + 1),
    localparam int unsigned WAIT_CNT_W = AGENT_TXN_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic dir_ing_init_done,
    input logic cfg_ing_enable,

    input logic                   fab_home_req_valid,
    input req_msg_t               fab_home_req,
    input logic     [NUM_CLS-1:0] home_fab_req_crd,
    input logic     [NUM_CLS-1:0] queue_in_ready,
    input logic     [Q_CNT_W-1:0] queue_count       [NUM_CLS],
    input logic     [Q_CNT_W-1:0] queue_crd_owed    [NUM_CLS],
    input logic                   granted_push,
    input logic                   granted_pop,
    input logic                   granted_valid,
    input logic     [NUM_CLS-1:0] queue_head_valid,
    input logic     [NUM_CLS-1:0] queue_pop,
    input ing_req_t [NUM_CLS-1:0] queue_head_req,
    input logic     [NUM_CLS-1:0] queue_head_err,

    input logic       home_fab_retry_valid,
    input retry_msg_t home_fab_retry,
    input logic       fab_home_retry_ready,

    input logic                       ing_trk_req_valid,
    input ing_req_t                   ing_trk_req,
    input logic      [NUM_RPOOLS-1:0] trk_ing_room,
    input logic      [NUM_RPOOLS-1:0] trk_ing_admit,
    input logic      [NUM_RPOOLS-1:0] wait_any,
    input logic                       ing_trk_retry_valid,
    input req_pool_e                  ing_trk_retry_rpool,
    input logic                       ing_trk_grant_valid,
    input req_pool_e                  ing_trk_grant_rpool,
    input logic                       ing_trk_cancel_valid,
    input req_pool_e                  ing_trk_cancel_rpool,

    input logic       head_valid,
    input ing_req_t   head_req,
    input logic       head_fault,
    input logic       head_retry_go,
    input logic       head_err_go,
    input ing_req_t   ack_head_req,
    input logic       ack_wanted,
    input logic       grant_go,
    input logic       grant_ready,
    input req_pool_e  grant_rpool,
    input logic       retry_in_valid,
    input retry_msg_t retry_in_msg,
    input logic       retry_in_ready,
    input logic       err_in_ready,

    input logic [WAIT_CNT_W-1:0] wait_vic_cnt[NUM_CACHE_AGENTS],
    input logic [WAIT_CNT_W-1:0] wait_coh_cnt[NUM_CACHE_AGENTS],
    input logic [WAIT_CNT_W-1:0] wait_io0_cnt[1],
    input logic [WAIT_CNT_W-1:0] wait_io1_cnt[1],
    input logic [WAIT_CNT_W-1:0] wait_iord_cnt[NUM_IO_AGENTS],
    input logic [WAIT_CNT_W-1:0] grant_vic_cnt[NUM_CACHE_AGENTS],
    input logic [WAIT_CNT_W-1:0] grant_coh_cnt[NUM_CACHE_AGENTS],
    input logic [WAIT_CNT_W-1:0] grant_io0_cnt[1],
    input logic [WAIT_CNT_W-1:0] grant_io1_cnt[1],
    input logic [WAIT_CNT_W-1:0] grant_iord_cnt[NUM_IO_AGENTS],

    input logic     ing_egr_rsp_valid,
    input rsp_msg_t ing_egr_rsp,
    input logic     egr_ing_rsp_ready,

    input logic                 fab_home_rsp_valid,
    input logic                 rsp_in_ready,
    input logic [RSP_CNT_W-1:0] rsp_count,
    input logic [RSP_CNT_W-1:0] rsp_crd_owed,
    input logic                 fab_home_dat_valid,
    input logic                 dat_in_ready,
    input logic [DAT_CNT_W-1:0] dat_count,
    input logic [DAT_CNT_W-1:0] dat_crd_owed,

    input logic    ing_buf_wr_valid,
    input buf_wr_t ing_buf_wr,
    input logic    buf_ing_wr_ready,
    input logic    ing_dat_done_valid
);

  function automatic req_class_e class_of(req_opcode_e opcode);
    if (opcode == REQ_VICTIM_CLEAN || opcode == REQ_VICTIM_DIRTY) begin
      return CLS_VICTIM;
    end
    if (opcode == REQ_IO_READ || opcode == REQ_IO_WRITE || opcode == REQ_IO_WRITE_PARTIAL) begin
      return CLS_IO;
    end
    return CLS_COH;
  endfunction

  function automatic req_pool_e rpool_of(req_opcode_e opcode, agent_id_t src);
    case (class_of(
        opcode
    ))
      CLS_VICTIM: return RPOOL_VICTIM;
      CLS_COH: return RPOOL_COH;
      default: begin
        if (opcode == REQ_IO_READ) begin
          return RPOOL_IO_READ;
        end
        return (src == AGENT_W'(IO_AGENT_BASE)) ? RPOOL_IO0 : RPOOL_IO1;
      end
    endcase
  endfunction

  function automatic int unsigned lane_of(req_pool_e rpool, agent_id_t agent);
    case (rpool)
      RPOOL_VICTIM, RPOOL_COH: return int'(agent);
      RPOOL_IO_READ: return int'(agent) - IO_AGENT_BASE;
      default: return 0;
    endcase
  endfunction

  // Waiting and granted counts of every retry pool and lane, unused lanes zero
  typedef logic [WAIT_CNT_W-1:0] wait_cnt_t;

  wait_cnt_t wait_cnt [NUM_RPOOLS][NUM_CACHE_AGENTS];
  wait_cnt_t grant_cnt[NUM_RPOOLS][NUM_CACHE_AGENTS];

  always_comb begin
    wait_cnt  = '{default: '{default: '0}};
    grant_cnt = '{default: '{default: '0}};
    for (int lane = 0; lane < NUM_CACHE_AGENTS; lane++) begin
      wait_cnt[RPOOL_VICTIM][lane]  = wait_vic_cnt[lane];
      wait_cnt[RPOOL_COH][lane]     = wait_coh_cnt[lane];
      grant_cnt[RPOOL_VICTIM][lane] = grant_vic_cnt[lane];
      grant_cnt[RPOOL_COH][lane]    = grant_coh_cnt[lane];
    end
    wait_cnt[RPOOL_IO0][0]  = wait_io0_cnt[0];
    wait_cnt[RPOOL_IO1][0]  = wait_io1_cnt[0];
    grant_cnt[RPOOL_IO0][0] = grant_io0_cnt[0];
    grant_cnt[RPOOL_IO1][0] = grant_io1_cnt[0];
    for (int lane = 0; lane < NUM_IO_AGENTS; lane++) begin
      wait_cnt[RPOOL_IO_READ][lane]  = wait_iord_cnt[lane];
      grant_cnt[RPOOL_IO_READ][lane] = grant_iord_cnt[lane];
    end
  end

  // Granted resends held apart from their class queues, per class
  logic [Q_CNT_W-1:0] granted_held_q[NUM_CLS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_held_q <= '{default: '0};
    end else begin
      for (int cls = 0; cls < NUM_CLS; cls++) begin
        granted_held_q[cls] <= granted_held_q[cls] +
            Q_CNT_W'(granted_push && (class_of(fab_home_req.opcode) == req_class_e'(cls))) -
            Q_CNT_W'(granted_pop && (head_req.cls == req_class_e'(cls)));
      end
    end
  end

  // Request queues and credits
  a_req_q_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      fab_home_req_valid |-> granted_push || queue_in_ready[class_of(
      fab_home_req.opcode
  )]);

  a_granted_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      granted_push |-> fab_home_req_valid && fab_home_req.granted);

  a_req_crd_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) (home_fab_req_crd != '0) |-> $past(
      dir_ing_init_done && cfg_ing_enable
  ));

  for (genvar cls = 0; cls < NUM_CLS; cls++) begin : g_cls
    a_req_crd_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        ({2'b0, queue_count[cls]} + {2'b0, granted_held_q[cls]} + {2'b0, queue_crd_owed[cls]}) <=
        (Q_CNT_W + 2)'(REQ_Q_DEPTH));
  end

  // Retry path handshake
  a_retry_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      home_fab_retry_valid && !fab_home_retry_ready |=>
      home_fab_retry_valid && $stable(
      home_fab_retry
  ));

  // Admission. The class head (ack_head_req) is the one that can be retried, beside a resend
  // that takes the tracker port.
  a_granted_never_retried :
  assert property (@(posedge clk) disable iff (!rst_n) head_retry_go |-> !ack_head_req.msg.granted);

  a_granted_always_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && head_req.msg.granted && !head_fault |-> ing_trk_req_valid);

  // A held resend has the tracker port, and no new request is admitted while it waits
  a_granted_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      granted_valid |-> head_valid && head_req.msg.granted &&
      !(ing_trk_req_valid && !ing_trk_req.msg.granted));

  // A request with a bad opcode, or from an agent that may not use its class, never reaches the
  // tracker, which is what the directory decision proof assumes
  logic trk_req_io;
  logic trk_req_source_ok;

  assign trk_req_io = (ing_trk_req.msg.opcode == REQ_IO_READ) ||
      (ing_trk_req.msg.opcode == REQ_IO_WRITE) || (ing_trk_req.msg.opcode == REQ_IO_WRITE_PARTIAL);
  assign trk_req_source_ok = (ing_trk_req.msg.opcode <= REQ_IO_WRITE_PARTIAL) && (trk_req_io ?
      (ing_trk_req.msg.src inside {AGENT_W'(IO_AGENT_BASE), AGENT_W'(IO_AGENT_BASE + 1)}) :
      (ing_trk_req.msg.src < AGENT_W'(NUM_CACHE_AGENTS)));

  a_req_source :
  assert property (@(posedge clk) disable iff (!rst_n) ing_trk_req_valid |-> trk_req_source_ok);

  a_req_rpool :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_trk_req_valid |-> ing_trk_req.rpool == rpool_of(
      ing_trk_req.msg.opcode, ing_trk_req.msg.src
  ));

  // A new request passes retried ones only on its pool's admit, which keeps back the entries for
  // the grants the pool can still make
  a_admit_beyond_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_trk_req_valid && !ing_trk_req.msg.granted |-> trk_ing_admit[ing_trk_req.rpool]);

  a_admit_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) (trk_ing_admit & ~trk_ing_room) == '0);

  a_retry_without_admit :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_retry_go |-> !trk_ing_admit[ack_head_req.rpool]);

  a_retry_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_trk_retry_valid == head_retry_go &&
      (!ing_trk_retry_valid || ing_trk_retry_rpool == ack_head_req.rpool));

  a_grant_needs_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_trk_grant_valid |-> trk_ing_room[ing_trk_grant_rpool] && wait_any[ing_trk_grant_rpool]);

  // Retry-path messages carry the retry class of their request or grant
  a_retry_ack_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_retry_go |-> retry_in_msg.opcode == RTY_RETRY_ACK &&
      retry_in_msg.cls == retry_class_of(
      rpool_of(ack_head_req.msg.opcode, ack_head_req.msg.src)
  ) && retry_in_msg.tgt == ack_head_req.msg.src && retry_in_msg.txn == ack_head_req.msg.txn);

  a_grant_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_go |-> retry_in_valid && retry_in_msg.opcode == RTY_CREDIT_GRANT &&
      retry_in_msg.cls == retry_class_of(
      grant_rpool
  ) && lane_of(
      grant_rpool, retry_in_msg.tgt
  ) < NUM_CACHE_AGENTS && wait_cnt[grant_rpool][lane_of(
      grant_rpool, retry_in_msg.tgt
  )] != '0);

  a_grant_agent :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_go |-> ((grant_rpool == RPOOL_VICTIM || grant_rpool == RPOOL_COH) ?
      (retry_in_msg.tgt < AGENT_W'(NUM_CACHE_AGENTS)) :
      (grant_rpool == RPOOL_IO0) ? (retry_in_msg.tgt == AGENT_W'(IO_AGENT_BASE)) :
      (grant_rpool == RPOOL_IO1) ? (retry_in_msg.tgt == AGENT_W'(IO_AGENT_BASE + 1)) :
      (retry_in_msg.tgt inside {AGENT_W'(IO_AGENT_BASE), AGENT_W'(IO_AGENT_BASE + 1)})));

  // A granted request is taken only on a grant of its own agent and retry class
  a_grant_spent_in_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_trk_req_valid && ing_trk_req.msg.granted |-> grant_cnt[rpool_of(
      ing_trk_req.msg.opcode, ing_trk_req.msg.src
  )][lane_of(
      rpool_of(ing_trk_req.msg.opcode, ing_trk_req.msg.src), ing_trk_req.msg.src
  )] != '0);

  a_one_room_user :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ing_trk_req_valid && !ing_trk_req.msg.granted && ing_trk_grant_valid));

  // A cancel returns the claim of a granted request that is refused, in the request's own pool
  a_cancel_refused_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_trk_cancel_valid |-> head_valid && head_fault && head_req.msg.granted &&
      !ing_trk_req_valid && (ing_trk_cancel_rpool == head_req.rpool));

  a_retry_msg_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_retry_go |-> !ing_trk_grant_valid && !(ing_trk_req_valid && !ing_trk_req.msg.granted));

  // On the retry path a grant goes ahead of a RetryAck, which waits for at most RETRY_ACK_WAIT
  // grants in a row
  logic [$clog2(RETRY_ACK_WAIT+2)-1:0] ack_passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_passed_q <= '0;
    end else if (head_retry_go) begin
      ack_passed_q <= '0;
    end else if (ack_wanted && grant_go) begin
      ack_passed_q <= ack_passed_q + 1'b1;
    end
  end

  a_ack_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ack_passed_q <= ($clog2(
      RETRY_ACK_WAIT + 2
  ))'(RETRY_ACK_WAIT));

  a_grant_before_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_retry_go && grant_ready |-> ack_passed_q == ($clog2(
      RETRY_ACK_WAIT + 2
  ))'(RETRY_ACK_WAIT));

  // Hold before RetryAck
  // Cycles each class queue has had its head, counted up to RETRY_HOLD
  localparam int unsigned AGE_W = $clog2(RETRY_HOLD + 1);

  logic [AGE_W-1:0] head_age_q[NUM_CLS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_age_q <= '{default: '0};
    end else begin
      for (int cls = 0; cls < NUM_CLS; cls++) begin
        if (queue_pop[cls] || !queue_head_valid[cls]) begin
          head_age_q[cls] <= '0;
        end else if (head_age_q[cls] != AGE_W'(RETRY_HOLD)) begin
          head_age_q[cls] <= head_age_q[cls] + 1'b1;
        end
      end
    end
  end

  a_ack_after_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_retry_go && (ack_head_req.cls != CLS_IO) |->
      head_age_q[ack_head_req.cls] == AGE_W'(RETRY_HOLD));

  // A class head can take an entry, or go at once to be retried (I/O, or after its hold) or
  // refused
  logic [NUM_CLS-1:0] head_claims;
  logic [NUM_CLS-1:0] head_can_go;

  for (genvar cls = 0; cls < NUM_CLS; cls++) begin : g_head
    assign head_claims[cls] = queue_head_valid[cls] && !queue_head_err[cls] &&
        !queue_head_req[cls].msg.granted && trk_ing_admit[queue_head_req[cls].rpool];
    assign head_can_go[cls] = queue_head_valid[cls] && (head_claims[cls] || queue_head_err[cls] ||
        queue_head_req[cls].msg.granted || (cls == int'(CLS_IO)) ||
        (head_age_q[cls] == AGE_W'(RETRY_HOLD)));
  end

  // While the retry path and the error queue have room and no grant takes the cycle, a head that
  // can go is not left waiting: a request goes to the tracker, or the head served in its place is
  // retried or refused. An I/O head is never held.
  a_no_idle_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_can_go != '0) && retry_in_ready && err_in_ready && !grant_go |->
      ing_trk_req_valid || head_retry_go || head_err_go);

  a_io_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_head_valid[CLS_IO] && retry_in_ready && err_in_ready && !grant_go |->
      ing_trk_req_valid || head_retry_go || head_err_go);

  // No Victim head takes an entry in a cycle where a coherent head that has waited could, while
  // the Victim has waited fewer than VICTIM_YIELD cycles
  a_victim_yields :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_trk_req_valid && !ing_trk_req.msg.granted && (ing_trk_req.cls == CLS_VICTIM) |->
      !(head_claims[CLS_COH] && (head_age_q[CLS_COH] != '0) &&
        (head_age_q[CLS_VICTIM] < AGE_W'(VICTIM_YIELD))));

  // Unspent grants per retry pool, from the grant until its resend is accepted or cancelled
  typedef logic [WAIT_CNT_W+4:0] sum_t;

  sum_t unspent_q  [NUM_RPOOLS];
  sum_t lane_grants[NUM_RPOOLS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unspent_q <= '{default: '0};
    end else begin
      for (int pool = 0; pool < NUM_RPOOLS; pool++) begin
        unspent_q[pool] <= unspent_q[pool] +
            sum_t'(ing_trk_grant_valid && (ing_trk_grant_rpool == req_pool_e'(pool))) -
            sum_t'(ing_trk_req_valid && ing_trk_req.msg.granted &&
                   (ing_trk_req.rpool == req_pool_e'(pool))) -
            sum_t'(ing_trk_cancel_valid && (ing_trk_cancel_rpool == req_pool_e'(pool)));
      end
    end
  end

  always_comb begin
    lane_grants = '{default: '0};
    for (int pool = 0; pool < NUM_RPOOLS; pool++) begin
      for (int lane = 0; lane < NUM_CACHE_AGENTS; lane++) begin
        lane_grants[pool] = lane_grants[pool] + sum_t'(grant_cnt[pool][lane]);
      end
    end
  end

  a_grant_below_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_trk_grant_valid |-> unspent_q[ing_trk_grant_rpool] < sum_t'(GRANT_CAP));

  for (genvar pool = 0; pool < NUM_RPOOLS; pool++) begin : g_cap
    a_unspent_cap :
    assert property (@(posedge clk) disable iff (!rst_n) unspent_q[pool] <= sum_t'(GRANT_CAP));

    a_unspent_lanes :
    assert property (@(posedge clk) disable iff (!rst_n) lane_grants[pool] == unspent_q[pool]);
  end

  // Waiting and granted counts never wrap
  function automatic logic wrapped(wait_cnt_t now, wait_cnt_t prev);
    return (now == '0 && prev == '1) || (now == '1 && prev == '0);
  endfunction

  wait_cnt_t wait_vic_prev_q [NUM_CACHE_AGENTS];
  wait_cnt_t wait_coh_prev_q [NUM_CACHE_AGENTS];
  wait_cnt_t grant_vic_prev_q[NUM_CACHE_AGENTS];
  wait_cnt_t grant_coh_prev_q[NUM_CACHE_AGENTS];
  wait_cnt_t io_prev_q       [               8];
  logic      prev_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
    end else begin
      prev_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    wait_vic_prev_q  <= wait_vic_cnt;
    wait_coh_prev_q  <= wait_coh_cnt;
    grant_vic_prev_q <= grant_vic_cnt;
    grant_coh_prev_q <= grant_coh_cnt;
    io_prev_q[0]     <= wait_io0_cnt[0];
    io_prev_q[1]     <= wait_io1_cnt[0];
    io_prev_q[2]     <= grant_io0_cnt[0];
    io_prev_q[3]     <= grant_io1_cnt[0];
    io_prev_q[4]     <= wait_iord_cnt[0];
    io_prev_q[5]     <= wait_iord_cnt[1];
    io_prev_q[6]     <= grant_iord_cnt[0];
    io_prev_q[7]     <= grant_iord_cnt[1];
  end

  for (genvar lane = 0; lane < NUM_CACHE_AGENTS; lane++) begin : g_lane
    a_cnt_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) prev_valid_q |-> !wrapped(
        wait_vic_cnt[lane], wait_vic_prev_q[lane]
    ) && !wrapped(
        wait_coh_cnt[lane], wait_coh_prev_q[lane]
    ) && !wrapped(
        grant_vic_cnt[lane], grant_vic_prev_q[lane]
    ) && !wrapped(
        grant_coh_cnt[lane], grant_coh_prev_q[lane]
    ));
  end

  a_io_cnt_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) prev_valid_q |-> !wrapped(
      wait_io0_cnt[0], io_prev_q[0]
  ) && !wrapped(
      wait_io1_cnt[0], io_prev_q[1]
  ) && !wrapped(
      grant_io0_cnt[0], io_prev_q[2]
  ) && !wrapped(
      grant_io1_cnt[0], io_prev_q[3]
  ) && !wrapped(
      wait_iord_cnt[0], io_prev_q[4]
  ) && !wrapped(
      wait_iord_cnt[1], io_prev_q[5]
  ) && !wrapped(
      grant_iord_cnt[0], io_prev_q[6]
  ) && !wrapped(
      grant_iord_cnt[1], io_prev_q[7]
  ));

  // Error responses to the egress
  a_egr_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_egr_rsp_valid && !egr_ing_rsp_ready |=> ing_egr_rsp_valid && $stable(
      ing_egr_rsp
  ));

  // Inbound RSP and DAT
  a_rsp_q_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fab_home_rsp_valid |-> rsp_in_ready);

  a_dat_q_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fab_home_dat_valid |-> dat_in_ready);

  a_rsp_crd_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      ({1'b0, rsp_count} + {1'b0, rsp_crd_owed}) <= (RSP_CNT_W + 1)'(RSP_IN_DEPTH));

  a_dat_crd_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      ({1'b0, dat_count} + {1'b0, dat_crd_owed}) <= (DAT_CNT_W + 1)'(DAT_IN_DEPTH));

  a_buf_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_buf_wr_valid && !buf_ing_wr_ready |=> ing_buf_wr_valid && $stable(
      ing_buf_wr
  ));

  a_dat_done_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_dat_done_valid |-> ing_buf_wr_valid && buf_ing_wr_ready);

endmodule

bind wf_fab_ingress wf_fab_ingress_chk u_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .dir_ing_init_done   (dir_ing_init_done),
    .cfg_ing_enable      (cfg_ing_enable),
    .fab_home_req_valid  (fab_home_req_valid),
    .fab_home_req        (fab_home_req),
    .home_fab_req_crd    (home_fab_req_crd),
    .queue_in_ready      (u_req.queue_in_ready),
    .queue_count         (u_req.queue_count),
    .queue_crd_owed      (u_req.queue_crd_owed),
    .granted_push        (u_req.granted_push),
    .granted_pop         (u_req.granted_pop),
    .granted_valid       (u_req.granted_valid),
    .queue_head_valid    (u_req.queue_head_valid),
    .queue_pop           (u_req.queue_pop),
    .queue_head_req      ({
      u_req.queue_head[2].req, u_req.queue_head[1].req, u_req.queue_head[0].req
    }),
    .queue_head_err      ({
      u_req.queue_head[2].err_slice || u_req.queue_head[2].err_proto,
      u_req.queue_head[1].err_slice || u_req.queue_head[1].err_proto,
      u_req.queue_head[0].err_slice || u_req.queue_head[0].err_proto
    }),
    .home_fab_retry_valid(home_fab_retry_valid),
    .home_fab_retry      (home_fab_retry),
    .fab_home_retry_ready(fab_home_retry_ready),
    .ing_trk_req_valid   (ing_trk_req_valid),
    .ing_trk_req         (ing_trk_req),
    .trk_ing_room        (trk_ing_room),
    .trk_ing_admit       (trk_ing_admit),
    .wait_any            (u_req.wait_any),
    .ing_trk_retry_valid (ing_trk_retry_valid),
    .ing_trk_retry_rpool (ing_trk_retry_rpool),
    .ing_trk_grant_valid (ing_trk_grant_valid),
    .ing_trk_grant_rpool (ing_trk_grant_rpool),
    .ing_trk_cancel_valid(ing_trk_cancel_valid),
    .ing_trk_cancel_rpool(ing_trk_cancel_rpool),
    .head_valid          (u_req.head_valid),
    .head_req            (u_req.head.req),
    .head_fault          (u_req.head_fault),
    .head_retry_go       (u_req.head_retry_go),
    .head_err_go         (u_req.head_err_go),
    .ack_head_req        (u_req.cls_head.req),
    .ack_wanted          (u_req.cls_retry),
    .grant_go            (u_req.grant_go),
    .grant_ready         (u_req.pool_grant_valid),
    .grant_rpool         (u_req.grant_rpool),
    .retry_in_valid      (u_req.head_retry_go || u_req.grant_go),
    .retry_in_msg        (u_req.retry_msg),
    .retry_in_ready      (u_req.retry_in_ready),
    .err_in_ready        (u_req.err_in_ready),
    .wait_vic_cnt        (u_req.g_pool[0].u_wait.count_q),
    .wait_coh_cnt        (u_req.g_pool[1].u_wait.count_q),
    .wait_io0_cnt        (u_req.g_pool[2].u_wait.count_q),
    .wait_io1_cnt        (u_req.g_pool[3].u_wait.count_q),
    .wait_iord_cnt       (u_req.g_pool[4].u_wait.count_q),
    .grant_vic_cnt       (u_req.g_pool[0].u_grant.count_q),
    .grant_coh_cnt       (u_req.g_pool[1].u_grant.count_q),
    .grant_io0_cnt       (u_req.g_pool[2].u_grant.count_q),
    .grant_io1_cnt       (u_req.g_pool[3].u_grant.count_q),
    .grant_iord_cnt      (u_req.g_pool[4].u_grant.count_q),
    .ing_egr_rsp_valid   (ing_egr_rsp_valid),
    .ing_egr_rsp         (ing_egr_rsp),
    .egr_ing_rsp_ready   (egr_ing_rsp_ready),
    .fab_home_rsp_valid  (fab_home_rsp_valid),
    .rsp_in_ready        (u_sink.rsp_in_ready),
    .rsp_count           (u_sink.rsp_count),
    .rsp_crd_owed        (u_sink.rsp_crd_owed),
    .fab_home_dat_valid  (fab_home_dat_valid),
    .dat_in_ready        (u_sink.dat_in_ready),
    .dat_count           (u_sink.dat_count),
    .dat_crd_owed        (u_sink.dat_crd_owed),
    .ing_buf_wr_valid    (ing_buf_wr_valid),
    .ing_buf_wr          (ing_buf_wr),
    .buf_ing_wr_ready    (buf_ing_wr_ready),
    .ing_dat_done_valid  (ing_dat_done_valid)
);
