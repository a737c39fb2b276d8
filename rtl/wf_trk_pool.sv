// Tracker pool accounting: entries in use per pool, credit grants held per retry pool, the
// grants still owed to retried requests, room and admission.
// A request is charged to its own reserved pool while that pool has an unclaimed entry and to the
// shared pool otherwise. A grant claims an entry the same way when it is given, and the granted
// request later takes the claim over, or the ingress cancels the claim when it refuses the request.
// Room (an unclaimed entry the retry pool may use, for grants) and admit (more such entries than
// the grants the pool can still make, for new requests) are registered and count claims, not just
// entries in use. The ingress makes at most one new claim per cycle (an admission or a grant), so
// neither holds an entry back. Eviction entries come back on a release port of their own,
// registered, beside the one request release per cycle.
module wf_trk_pool
  import wf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic      alloc_valid,
    input  req_pool_e alloc_rpool,
    input  logic      alloc_granted,
    output pool_e     alloc_pool,

    input logic      grant_valid,
    input req_pool_e grant_rpool,

    input logic      cancel_valid,
    input req_pool_e cancel_rpool,

    input logic      retry_valid,
    input req_pool_e retry_rpool,

    input logic  rel_valid,
    input pool_e rel_pool,

    input logic  evc_rel_valid,
    input pool_e evc_rel_pool,

    input  logic  hold_want,
    output logic  hold_take,
    output pool_e hold_pool,

    output logic [NUM_RPOOLS-1:0] room,
    output logic [NUM_RPOOLS-1:0] admit,
    output logic [ TRK_CNT_W-1:0] used     [ NUM_POOLS],
    output logic [ TRK_CNT_W-1:0] grant_rsv[NUM_RPOOLS],
    output logic [ TRK_CNT_W-1:0] grant_shr[NUM_RPOOLS]
);

  localparam int unsigned SUM_W = TRK_CNT_W + 2;
  localparam int STEP_BIAS = 3;
  localparam int unsigned STEPS = 7;
  localparam int unsigned STEP_W = 3;
  localparam int unsigned OWED_W = AGENT_TXN_W + $clog2(NUM_CACHE_AGENTS) + 1;
  localparam int unsigned MARGIN_W = OWED_W + 2;
  localparam int ADMIT_BIAS = 2 * STEP_BIAS;
  localparam int unsigned ADMIT_STEPS = 12;
  localparam int unsigned ADMIT_STEP_W = 4;

  logic [TRK_CNT_W-1:0] used_q[NUM_POOLS];
  logic [TRK_CNT_W-1:0] used_n[NUM_POOLS];
  logic [TRK_CNT_W-1:0] rsv_q[NUM_RPOOLS];
  logic [TRK_CNT_W-1:0] rsv_n[NUM_RPOOLS];
  logic [TRK_CNT_W-1:0] shr_q[NUM_RPOOLS];
  logic [TRK_CNT_W-1:0] shr_n[NUM_RPOOLS];
  logic [NUM_RPOOLS-1:0] room_q;
  logic [NUM_RPOOLS-1:0] room_n;
  logic [NUM_RPOOLS-1:0] admit_q;
  logic [NUM_RPOOLS-1:0] admit_n;
  logic [OWED_W-1:0] owed_q[NUM_RPOOLS];
  logic [OWED_W-1:0] owed_n[NUM_RPOOLS];
  logic [OWED_W-1:0] can_grant_q[NUM_RPOOLS];
  logic [OWED_W-1:0] cap_left_q[NUM_RPOOLS];
  logic [NUM_RPOOLS-1:0] owed_below_cap;
  logic [NUM_RPOOLS-1:0] owed_at_cap;
  logic [NUM_RPOOLS-1:0] spend;
  logic [NUM_RPOOLS-1:0] can_grant_up;
  logic signed [MARGIN_W-1:0] margin_q[NUM_RPOOLS];
  logic [ADMIT_STEPS-1:0] admit_above[NUM_RPOOLS];
  logic [ADMIT_STEP_W-1:0] admit_step[NUM_RPOOLS];
  logic [SUM_W-1:0] shared_claim_q;
  logic [SUM_W-1:0] own_claim_q[NUM_RPOOLS];
  logic [STEPS-1:0] own_below[NUM_RPOOLS];
  logic [STEPS-1:0] shared_below;
  logic [STEP_W-1:0] own_step[NUM_RPOOLS];
  logic [STEP_W-1:0] shared_step;
  logic [NUM_RPOOLS-1:0] grant_to_own;
  logic [NUM_RPOOLS-1:0] grant_to_other;
  logic alloc_own;
  logic alloc_same_rsv;
  logic cancel_rsv;
  logic cancel_shr;
  logic grant_to_rsv;
  logic grant_to_shr;
  logic evict_room;
  logic shared_room;
  logic evc_rel_shared;

  function automatic pool_e own_pool(req_pool_e rpool);
    case (rpool)
      RPOOL_VICTIM: return POOL_VICTIM;
      RPOOL_IO0: return POOL_IO0;
      RPOOL_IO1: return POOL_IO1;
      default: return POOL_SHARED;
    endcase
  endfunction

  function automatic logic [TRK_CNT_W-1:0] own_size(req_pool_e rpool);
    case (rpool)
      RPOOL_VICTIM: return TRK_CNT_W'(RSV_VICTIM);
      RPOOL_IO0, RPOOL_IO1: return TRK_CNT_W'(RSV_IO);
      default: return '0;
    endcase
  endfunction

  // Eviction hold. It leaves room for an allocation and a grant in this cycle whether or not
  // they come, and ignores this cycle's release, so the check needs only registered counts and
  // stays off the allocation path.
  always_comb begin
    shared_claim_q = SUM_W'(used_q[POOL_SHARED]);
    for (int p = 0; p < NUM_RPOOLS; p++) begin
      shared_claim_q = shared_claim_q + SUM_W'(shr_q[p]);
    end
  end

  assign evict_room  = (used_q[POOL_EVICT] < TRK_CNT_W'(RSV_EVICT));
  assign shared_room = (shared_claim_q + SUM_W'(2) < SUM_W'(POOL_SHARED_SIZE));
  assign hold_take   = hold_want && (evict_room || shared_room);
  assign hold_pool   = evict_room ? POOL_EVICT : POOL_SHARED;

  // Steps of one cycle, against the claims registered at its start. Room is one of a few
  // compares of registered claims with constants, picked by the step, which keeps the release
  // pick and the ingress inputs off the adders. Steps are biased by three, the most a claim can
  // fall in one cycle.
  always_comb begin
    for (int p = 0; p < NUM_RPOOLS; p++) begin
      own_claim_q[p] = SUM_W'(used_q[own_pool(req_pool_e'(p))]) + SUM_W'(rsv_q[p]);
      for (int k = 0; k < STEPS; k++) begin
        own_below[p][k] = (own_size(req_pool_e'(p)) != '0) &&
            (int'(own_claim_q[p]) + k < int'(own_size(req_pool_e'(p))) + STEP_BIAS);
      end
    end
    for (int k = 0; k < STEPS; k++) begin
      shared_below[k] = (int'(shared_claim_q) + k < int'(POOL_SHARED_SIZE) + STEP_BIAS);
    end
  end

  // Admission margin: unclaimed entries the retry pool may use, less the grants it can still
  // make, which are those it owes up to the cap on unspent grants. A pool at its cap takes no
  // grant, so new requests may use what frees meanwhile. A pool without a reserve of its own
  // counts only shared entries.
  always_comb begin
    for (int p = 0; p < NUM_RPOOLS; p++) begin
      cap_left_q[p] = OWED_W'(GRANT_CAP) - OWED_W'(rsv_q[p]) - OWED_W'(shr_q[p]);
      owed_below_cap[p] = (owed_q[p] < cap_left_q[p]);
      owed_at_cap[p] = (owed_q[p] == cap_left_q[p]);
      can_grant_q[p] = owed_below_cap[p] ? owed_q[p] : cap_left_q[p];
      margin_q[p] = MARGIN_W'(POOL_SHARED_SIZE) - MARGIN_W'(shared_claim_q) -
          MARGIN_W'(can_grant_q[p]);
      if (own_size(req_pool_e'(p)) != '0) begin
        margin_q[p] = margin_q[p] + MARGIN_W'(own_size(req_pool_e'(p))) - MARGIN_W'(own_claim_q[p]);
      end
      for (int k = 0; k < ADMIT_STEPS; k++) begin
        admit_above[p][k] = (margin_q[p] + MARGIN_W'(ADMIT_BIAS) > MARGIN_W'(k));
      end
    end
  end

  // Charge of this cycle's allocation, from the claims at the start of the cycle. The compares
  // come from registers, so the request's pool only selects among them.
  always_comb begin
    alloc_pool = POOL_SHARED;
    if (alloc_granted) begin
      if (rsv_q[alloc_rpool] != '0) begin
        alloc_pool = own_pool(alloc_rpool);
      end
    end else if (own_below[alloc_rpool][STEP_BIAS]) begin
      alloc_pool = own_pool(alloc_rpool);
    end
  end

  assign alloc_own = alloc_valid && (alloc_pool != POOL_SHARED);
  assign alloc_same_rsv = alloc_own && alloc_granted && (alloc_rpool == cancel_rpool);
  assign cancel_rsv = cancel_valid && (rsv_q[cancel_rpool] > TRK_CNT_W'(alloc_same_rsv));
  assign cancel_shr = cancel_valid && !cancel_rsv;

  // A grant claims its own pool when release, allocation and cancel leave it room
  always_comb begin
    for (int p = 0; p < NUM_RPOOLS; p++) begin
      own_step[p] = STEP_W'(STEP_BIAS)
          + STEP_W'(alloc_own && !alloc_granted && (alloc_rpool == req_pool_e'(p)))
          - STEP_W'(rel_valid && (rel_pool == own_pool(req_pool_e'(p))) &&
          (own_size(req_pool_e'(p)) != '0)) -
          STEP_W'(cancel_rsv && (cancel_rpool == req_pool_e'(p)));
    end
  end

  assign grant_to_rsv   = grant_valid && own_below[grant_rpool][own_step[grant_rpool]];
  assign grant_to_shr   = grant_valid && !grant_to_rsv;

  // The eviction release is registered, so it joins the early terms
  assign evc_rel_shared = evc_rel_valid && (evc_rel_pool == POOL_SHARED);

  // Shared steps leave the grant out, and the grant's claim picks between neighbouring compares
  // at the end, since it is the latest term
  always_comb begin
    shared_step = STEP_W'(STEP_BIAS) - STEP_W'(evc_rel_shared)
        + STEP_W'(alloc_valid && !alloc_granted && !alloc_own)
        - STEP_W'(rel_valid && (rel_pool == POOL_SHARED)) - STEP_W'(cancel_shr)
        + STEP_W'(hold_take && (hold_pool == POOL_SHARED));
    for (int p = 0; p < NUM_RPOOLS; p++) begin
      grant_to_own[p] = grant_to_rsv && (grant_rpool == req_pool_e'(p));
      room_n[p] = (grant_to_own[p] ? own_below[p][own_step[p]+1] : own_below[p][own_step[p]]) ||
          (grant_to_shr ? shared_below[shared_step+1] : shared_below[shared_step]);
    end
  end

  // Admission for the next cycle. A grant takes one claim and one grant it could make of its own
  // pool, so it leaves that pool's margin as it was, and takes one more shared entry from every
  // other pool when it claims a shared one. The grants a pool can make are the lesser of those
  // owed and the room under its cap, so a retry adds one while fewer are owed, a spent or
  // cancelled grant adds one while more are owed, and both together add one when they are equal.
  always_comb begin
    for (int p = 0; p < NUM_RPOOLS; p++) begin
      spend[p] = (alloc_valid && alloc_granted && (alloc_rpool == req_pool_e'(p))) ||
          (cancel_valid && (cancel_rpool == req_pool_e'(p)));
      can_grant_up[p] = owed_below_cap[p] ? (retry_valid && (retry_rpool == req_pool_e'(p))) :
          owed_at_cap[p] ? (retry_valid && (retry_rpool == req_pool_e'(p)) && spend[p]) : spend[p];
      grant_to_other[p] = grant_to_shr && (grant_rpool != req_pool_e'(p));
      admit_step[p] = ADMIT_STEP_W'(own_step[p]) + ADMIT_STEP_W'(shared_step)
          + ADMIT_STEP_W'(can_grant_up[p]);
      admit_n[p] = grant_to_other[p] ? admit_above[p][admit_step[p]+1] : admit_above[p][admit_step[p]];
      owed_n[p] = owed_q[p] + OWED_W'(retry_valid && (retry_rpool == req_pool_e'(p)))
          - OWED_W'(grant_valid && (grant_rpool == req_pool_e'(p)));
    end
  end

  // Counts: releases, then allocation and cancel, then grant, then hold
  always_comb begin
    used_n = used_q;
    rsv_n  = rsv_q;
    shr_n  = shr_q;

    if (rel_valid) begin
      used_n[rel_pool] = used_n[rel_pool] - 1'b1;
    end
    if (evc_rel_valid) begin
      used_n[evc_rel_pool] = used_n[evc_rel_pool] - 1'b1;
    end

    if (alloc_valid) begin
      used_n[alloc_pool] = used_n[alloc_pool] + 1'b1;
      if (alloc_granted) begin
        if (alloc_own) begin
          rsv_n[alloc_rpool] = rsv_n[alloc_rpool] - 1'b1;
        end else begin
          shr_n[alloc_rpool] = shr_n[alloc_rpool] - 1'b1;
        end
      end
    end

    // A cancelled claim is given back the way a granted allocation would have taken it over
    if (cancel_rsv) begin
      rsv_n[cancel_rpool] = rsv_n[cancel_rpool] - 1'b1;
    end
    if (cancel_shr) begin
      shr_n[cancel_rpool] = shr_n[cancel_rpool] - 1'b1;
    end

    if (grant_to_rsv) begin
      rsv_n[grant_rpool] = rsv_n[grant_rpool] + 1'b1;
    end
    if (grant_to_shr) begin
      shr_n[grant_rpool] = shr_n[grant_rpool] + 1'b1;
    end

    if (hold_take) begin
      used_n[hold_pool] = used_n[hold_pool] + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q  <= '{default: '0};
      rsv_q   <= '{default: '0};
      shr_q   <= '{default: '0};
      room_q  <= '1;
      admit_q <= '1;
      owed_q  <= '{default: '0};
    end else begin
      used_q  <= used_n;
      rsv_q   <= rsv_n;
      shr_q   <= shr_n;
      room_q  <= room_n;
      admit_q <= admit_n;
      owed_q  <= owed_n;
    end
  end

  assign room      = room_q;
  assign admit     = admit_q;
  assign used      = used_q;
  assign grant_rsv = rsv_q;
  assign grant_shr = shr_q;

endmodule
