// Formal harness for wf_trk_pool: room and admission follow the unclaimed entries and the grants
// each pool can still make, and no pool is over-allocated, for any ingress that keeps to them
module wf_trk_pool_fv
  import wf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      alloc_valid,
    input req_pool_e alloc_rpool,
    input logic      alloc_granted,
    input logic      grant_valid,
    input req_pool_e grant_rpool,
    input logic      cancel_valid,
    input req_pool_e cancel_rpool,
    input logic      retry_valid,
    input req_pool_e retry_rpool,
    input logic      rel_valid,
    input pool_e     rel_pool,
    input logic      evc_rel_valid,
    input pool_e     evc_rel_pool,
    input logic      hold_want
);

  localparam int unsigned CNT_W = 14;
  localparam int unsigned OWED_MAX = NUM_CACHE_AGENTS << AGENT_TXN_W;

  typedef logic [CNT_W-1:0] cnt_t;

  pool_e                  alloc_pool;
  logic                   hold_take;
  pool_e                  hold_pool;
  logic  [NUM_RPOOLS-1:0] room;
  logic  [NUM_RPOOLS-1:0] admit;
  logic  [ TRK_CNT_W-1:0] used       [ NUM_POOLS];
  logic  [ TRK_CNT_W-1:0] grant_rsv  [NUM_RPOOLS];
  logic  [ TRK_CNT_W-1:0] grant_shr  [NUM_RPOOLS];

  wf_trk_pool u_pool (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (alloc_valid),
      .alloc_rpool  (alloc_rpool),
      .alloc_granted(alloc_granted),
      .alloc_pool   (alloc_pool),
      .grant_valid  (grant_valid),
      .grant_rpool  (grant_rpool),
      .cancel_valid (cancel_valid),
      .cancel_rpool (cancel_rpool),
      .retry_valid  (retry_valid),
      .retry_rpool  (retry_rpool),
      .rel_valid    (rel_valid),
      .rel_pool     (rel_pool),
      .evc_rel_valid(evc_rel_valid),
      .evc_rel_pool (evc_rel_pool),
      .hold_want    (hold_want),
      .hold_take    (hold_take),
      .hold_pool    (hold_pool),
      .room         (room),
      .admit        (admit),
      .used         (used),
      .grant_rsv    (grant_rsv),
      .grant_shr    (grant_shr)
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

  function automatic int unsigned own_size(req_pool_e rpool);
    case (rpool)
      RPOOL_VICTIM: return RSV_VICTIM;
      RPOOL_IO0, RPOOL_IO1: return RSV_IO;
      default: return 0;
    endcase
  endfunction

  function automatic pool_e own_pool(req_pool_e rpool);
    case (rpool)
      RPOOL_VICTIM: return POOL_VICTIM;
      RPOOL_IO0: return POOL_IO0;
      RPOOL_IO1: return POOL_IO1;
      default: return POOL_SHARED;
    endcase
  endfunction

  // Reserve size and pool of each retry pool
  cnt_t  own_cap[NUM_RPOOLS];
  pool_e own_at [NUM_RPOOLS];

  always_comb begin
    for (int unsigned pool = 0; pool < NUM_RPOOLS; pool++) begin
      own_cap[pool] = cnt_t'(own_size(req_pool_e'(pool)));
      own_at[pool]  = own_pool(req_pool_e'(pool));
    end
  end

  // Reference counts: entries in use per pool, claims per retry pool in its reserve and in the
  // shared entries, and grants owed per retry pool
  cnt_t used_q     [ NUM_POOLS];
  cnt_t own_claim_q[NUM_RPOOLS];
  cnt_t shr_claim_q[NUM_RPOOLS];
  cnt_t owed_q     [NUM_RPOOLS];
  cnt_t shr_taken;
  cnt_t own_free   [NUM_RPOOLS];
  cnt_t usable     [NUM_RPOOLS];
  cnt_t claims     [NUM_RPOOLS];
  cnt_t can_grant  [NUM_RPOOLS];

  always_comb begin
    shr_taken = used_q[POOL_SHARED];
    for (int unsigned pool = 0; pool < NUM_RPOOLS; pool++) begin
      shr_taken = shr_taken + shr_claim_q[pool];
    end
    for (int unsigned pool = 0; pool < NUM_RPOOLS; pool++) begin
      own_free[pool] = own_cap[pool] -
          ((own_cap[pool] != '0) ? used_q[own_at[pool]] : '0) -
          own_claim_q[pool];
      usable[pool] = own_free[pool] + cnt_t'(POOL_SHARED_SIZE) - shr_taken;
    end
  end

  // Grants a pool can still make: those it owes, up to the cap less its unspent grants
  always_comb begin
    for (int unsigned pool = 0; pool < NUM_RPOOLS; pool++) begin
      claims[pool] = own_claim_q[pool] + shr_claim_q[pool];
      can_grant[pool] = (claims[pool] >= cnt_t'(GRANT_CAP)) ? '0 : cnt_t'(GRANT_CAP) - claims[pool];
      if (owed_q[pool] < can_grant[pool]) begin
        can_grant[pool] = owed_q[pool];
      end
    end
  end

  // The ingress: one new claim a cycle (an admission or a grant), an admission only on admit, a
  // retry only without it, a grant only on room for a pool that owes one and holds fewer than
  // GRANT_CAP grants unspent, and a granted request or a cancel only on a claim, never both in one
  // cycle. A retry of the class head may come
  // beside a granted request or a cancel, but not beside an admission. Retry pools are the five
  // defined.
  always_comb begin
    m_rpools :
    assume ((alloc_rpool <= RPOOL_IO_READ) && (grant_rpool <= RPOOL_IO_READ) &&
                       (cancel_rpool <= RPOOL_IO_READ) && (retry_rpool <= RPOOL_IO_READ));
    m_one_claim : assume (!(alloc_valid && !alloc_granted && grant_valid));
    m_one_head :
    assume (!(alloc_valid && cancel_valid) && !(alloc_valid && !alloc_granted && retry_valid));
    m_admit : assume (!(alloc_valid && !alloc_granted) || admit[alloc_rpool]);
    m_retry : assume (!retry_valid || !admit[retry_rpool]);
    m_grant :
    assume (!grant_valid || (room[grant_rpool] && (owed_q[grant_rpool] != '0) &&
                             (claims[grant_rpool] < cnt_t'(GRANT_CAP))));
    m_claimed :
    assume (!(alloc_valid && alloc_granted) || (grant_rsv[alloc_rpool] + grant_shr[alloc_rpool] != '0));
    m_cancel : assume (!cancel_valid || (grant_rsv[cancel_rpool] + grant_shr[cancel_rpool] != '0));
    m_owed_max : assume (!retry_valid || (owed_q[retry_rpool] < cnt_t'(OWED_MAX)));
  end

  // The tracker releases only entries it holds, request entries on one port and eviction
  // entries on the other
  always_comb begin
    m_rel_held : assume (!rel_valid || ((rel_pool < POOL_EVICT) && (used_q[rel_pool] != '0)));
    m_evc_rel_held :
    assume (!evc_rel_valid || (((evc_rel_pool == POOL_EVICT) || (evc_rel_pool == POOL_SHARED)) &&
                               (used_q[evc_rel_pool] > cnt_t'(rel_valid && (rel_pool == evc_rel_pool)))));
  end

  // Reference update. Releases first, then allocation and cancel, then the grant and the hold.
  cnt_t used_n     [ NUM_POOLS];
  cnt_t own_claim_n[NUM_RPOOLS];
  cnt_t shr_claim_n[NUM_RPOOLS];
  cnt_t owed_n     [NUM_RPOOLS];

  always_comb begin
    used_n      = used_q;
    own_claim_n = own_claim_q;
    shr_claim_n = shr_claim_q;
    owed_n      = owed_q;

    if (rel_valid) begin
      used_n[rel_pool] = used_n[rel_pool] - 1'b1;
    end
    if (evc_rel_valid) begin
      used_n[evc_rel_pool] = used_n[evc_rel_pool] - 1'b1;
    end

    // A new request takes its reserve while that has an unclaimed entry, and a granted one
    // takes over its claim, the reserve's first
    if (alloc_valid && !alloc_granted) begin
      if (own_free[alloc_rpool] != '0) begin
        used_n[own_at[alloc_rpool]] = used_n[own_at[alloc_rpool]] + 1'b1;
      end else begin
        used_n[POOL_SHARED] = used_n[POOL_SHARED] + 1'b1;
      end
    end
    if (alloc_valid && alloc_granted) begin
      if (own_claim_q[alloc_rpool] != '0) begin
        used_n[own_at[alloc_rpool]] = used_n[own_at[alloc_rpool]] + 1'b1;
        own_claim_n[alloc_rpool]    = own_claim_n[alloc_rpool] - 1'b1;
      end else begin
        used_n[POOL_SHARED]      = used_n[POOL_SHARED] + 1'b1;
        shr_claim_n[alloc_rpool] = shr_claim_n[alloc_rpool] - 1'b1;
      end
    end
    if (cancel_valid) begin
      if (own_claim_n[cancel_rpool] != '0) begin
        own_claim_n[cancel_rpool] = own_claim_n[cancel_rpool] - 1'b1;
      end else begin
        shr_claim_n[cancel_rpool] = shr_claim_n[cancel_rpool] - 1'b1;
      end
    end

    if (retry_valid) begin
      owed_n[retry_rpool] = owed_n[retry_rpool] + 1'b1;
    end

    // A grant claims from the reserve while that has an unclaimed entry after this cycle's
    // release, allocation and cancel
    if (grant_valid) begin
      if ((own_cap[grant_rpool] != '0) && (used_n[own_at[grant_rpool]] + own_claim_n[grant_rpool] <
                                           own_cap[grant_rpool])) begin
        own_claim_n[grant_rpool] = own_claim_n[grant_rpool] + 1'b1;
      end else begin
        shr_claim_n[grant_rpool] = shr_claim_n[grant_rpool] + 1'b1;
      end
      owed_n[grant_rpool] = owed_n[grant_rpool] - 1'b1;
    end

    if (hold_take) begin
      used_n[hold_pool] = used_n[hold_pool] + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q      <= '{default: '0};
      own_claim_q <= '{default: '0};
      shr_claim_q <= '{default: '0};
      owed_q      <= '{default: '0};
    end else begin
      used_q      <= used_n;
      own_claim_q <= own_claim_n;
      shr_claim_q <= shr_claim_n;
      owed_q      <= owed_n;
    end
  end

  // Admission exactly beyond the grants the pool can make, room exactly while an entry the pool
  // may use is unclaimed, and every request charged where the reference charges it
  always_comb begin
    a_alloc_pool :
    assert (!(alloc_valid && !alloc_granted) ||
            (alloc_pool == ((own_free[alloc_rpool] != '0) ? own_at[alloc_rpool] : POOL_SHARED)));
    a_alloc_granted_pool :
    assert (!(alloc_valid && alloc_granted) ||
            (alloc_pool == ((own_claim_q[alloc_rpool] != '0) ? own_at[alloc_rpool] : POOL_SHARED)));
    a_hold_pool :
    assert (!hold_take || (hold_pool == ((used_q[POOL_EVICT] < cnt_t'(RSV_EVICT)) ? POOL_EVICT : POOL_SHARED)));

    // Nothing over-allocated
    a_shared_fits : assert (shr_taken <= cnt_t'(POOL_SHARED_SIZE));
    a_evict_fits : assert (used_q[POOL_EVICT] <= cnt_t'(RSV_EVICT));
  end

  for (genvar pool = 0; pool < NUM_RPOOLS; pool++) begin : g_rpool
    localparam req_pool_e RPOOL = req_pool_e'(pool);

    always_comb begin
      a_room : assert (room[pool] == (usable[pool] != '0));
      a_admit : assert (admit[pool] == (usable[pool] > can_grant[pool]));
      a_cap : assert (claims[pool] <= cnt_t'(GRANT_CAP));
      a_own_fits :
      assert ((own_cap[RPOOL] == '0) ? (own_claim_q[pool] == '0) :
              (used_q[own_at[RPOOL]] + own_claim_q[pool] <= own_cap[RPOOL]));

      // The registered counts follow the reference. These carry the induction.
      a_claim_own : assert (cnt_t'(grant_rsv[pool]) == own_claim_q[pool]);
      a_claim_shr : assert (cnt_t'(grant_shr[pool]) == shr_claim_q[pool]);
      a_owed : assert (cnt_t'(u_pool.owed_q[pool]) == owed_q[pool]);
      a_can_grant : assert (cnt_t'(u_pool.can_grant_q[pool]) == can_grant[pool]);
      a_owed_max : assert (owed_q[pool] <= cnt_t'(OWED_MAX));
    end
  end

  for (genvar pool = 0; pool < NUM_POOLS; pool++) begin : g_pool
    always_comb begin
      a_used : assert (cnt_t'(used[pool]) == used_q[pool]);
    end
  end

  // Reached: an admission beside grants owed, also with the pool at its cap, a retry and a spent
  // grant in one cycle of a pool that owes exactly what its cap leaves, a grant from a reserve
  // and one from the shared entries, and an eviction hold taken from the shared entries
  always_comb begin
    c_admit_beside : cover (alloc_valid && !alloc_granted && (owed_q[alloc_rpool] != '0));
    c_admit_at_cap :
    cover (alloc_valid && !alloc_granted && (owed_q[alloc_rpool] != '0) &&
           (claims[alloc_rpool] == cnt_t'(GRANT_CAP)));
    c_retry_spend_at_cap :
    cover (retry_valid && alloc_valid && alloc_granted && (alloc_rpool == retry_rpool) &&
           (owed_q[retry_rpool] != '0) &&
           (owed_q[retry_rpool] + claims[retry_rpool] == cnt_t'(GRANT_CAP)));
    c_grant_own :
    cover (grant_valid && (own_cap[grant_rpool] != '0) && (own_claim_n[grant_rpool] != own_claim_q[grant_rpool]));
    c_grant_shared :
    cover (grant_valid && (shr_claim_n[grant_rpool] != shr_claim_q[grant_rpool]));
    c_hold_shared : cover (hold_take && (hold_pool == POOL_SHARED));
    c_retry_beside_resend : cover (retry_valid && alloc_valid && alloc_granted && grant_valid);
  end

endmodule
