// Assertions for every wf_trk_pool, against a reference count of entries, claims and grants owed
// The disable iff samples the asynchronous reset on the clock
/* verilator lint_off SYNCASYNCNET */
module wf_trk_pool_chk
  import wf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      alloc_valid,
    input req_pool_e alloc_rpool,
    input logic      alloc_granted,
    input pool_e     alloc_pool,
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
    input logic      hold_take,
    input pool_e     hold_pool,

    input logic [NUM_RPOOLS-1:0] room,
    input logic [NUM_RPOOLS-1:0] admit,
    input logic [ TRK_CNT_W-1:0] used     [ NUM_POOLS],
    input logic [ TRK_CNT_W-1:0] grant_rsv[NUM_RPOOLS],
    input logic [ TRK_CNT_W-1:0] grant_shr[NUM_RPOOLS]
);

  typedef logic [15:0] cnt_t;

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

  // Reference: entries in use, claims in the reserve and in the shared entries, grants owed
  cnt_t used_q     [ NUM_POOLS];
  cnt_t own_claim_q[NUM_RPOOLS];
  cnt_t shr_claim_q[NUM_RPOOLS];
  cnt_t owed_q     [NUM_RPOOLS];
  cnt_t used_n     [ NUM_POOLS];
  cnt_t own_claim_n[NUM_RPOOLS];
  cnt_t shr_claim_n[NUM_RPOOLS];
  cnt_t owed_n     [NUM_RPOOLS];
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
      claims[pool] = own_claim_q[pool] + shr_claim_q[pool];
      can_grant[pool] = (claims[pool] >= cnt_t'(GRANT_CAP)) ? '0 : cnt_t'(GRANT_CAP) - claims[pool];
      if (owed_q[pool] < can_grant[pool]) begin
        can_grant[pool] = owed_q[pool];
      end
    end
  end

  // Releases, then allocation and cancel, then grant and hold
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
    if (grant_valid) begin
      if ((own_cap[grant_rpool] != '0) &&
          (used_n[own_at[grant_rpool]] + own_claim_n[grant_rpool] < own_cap[grant_rpool])) begin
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

  // Admission exactly beyond the grants the pool can make, grants only for an owed retry, an
  // unclaimed entry and room under the cap, and a granted request only on a claim
  a_admit_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && !alloc_granted |-> usable[alloc_rpool] > can_grant[alloc_rpool]);
  a_retry_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      retry_valid |-> usable[retry_rpool] <= can_grant[retry_rpool]);
  a_grant_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |-> can_grant[grant_rpool] != '0 && usable[grant_rpool] != '0);
  a_alloc_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && alloc_granted |-> own_claim_q[alloc_rpool] + shr_claim_q[alloc_rpool] != '0);
  a_cancel_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_valid |-> own_claim_q[cancel_rpool] + shr_claim_q[cancel_rpool] != '0);
  a_alloc_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && !alloc_granted |->
      alloc_pool == ((own_free[alloc_rpool] != '0) ? own_at[alloc_rpool] : POOL_SHARED));

  // Nothing over-allocated, and the registered counts follow the reference
  a_shared_fits :
  assert property (@(posedge clk) disable iff (!rst_n) shr_taken <= cnt_t'(POOL_SHARED_SIZE));
  a_evict_fits :
  assert property (@(posedge clk) disable iff (!rst_n) used_q[POOL_EVICT] <= cnt_t'(RSV_EVICT));

  for (genvar pool = 0; pool < NUM_RPOOLS; pool++) begin : g_rpool
    a_own_fits :
    assert property (@(posedge clk) disable iff (!rst_n)
        (own_cap[pool] == '0) ? (own_claim_q[pool] == '0) :
        (used_q[own_at[pool]] + own_claim_q[pool] <= own_cap[pool]));
    a_room :
    assert property (@(posedge clk) disable iff (!rst_n) room[pool] == (usable[pool] != '0));
    a_admit :
    assert property (@(posedge clk) disable iff (!rst_n)
        admit[pool] == (usable[pool] > can_grant[pool]));
    a_cap :
    assert property (@(posedge clk) disable iff (!rst_n) claims[pool] <= cnt_t'(GRANT_CAP));
    a_claims :
    assert property (@(posedge clk) disable iff (!rst_n)
        cnt_t'(grant_rsv[pool]) == own_claim_q[pool] && cnt_t'(grant_shr[pool]) == shr_claim_q[pool]);
  end

  for (genvar pool = 0; pool < NUM_POOLS; pool++) begin : g_pool
    a_used :
    assert property (@(posedge clk) disable iff (!rst_n) cnt_t'(used[pool]) == used_q[pool]);
  end

endmodule

bind wf_trk_pool wf_trk_pool_chk u_chk (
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
    .hold_take    (hold_take),
    .hold_pool    (hold_pool),
    .room         (room),
    .admit        (admit),
    .used         (used),
    .grant_rsv    (grant_rsv),
    .grant_shr    (grant_shr)
);
