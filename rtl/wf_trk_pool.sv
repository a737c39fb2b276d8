// Tracker pool accounting: entries in use per pool, credit grants held per request pool, room.
// A request is charged to its own reserved pool while that pool has an unclaimed entry and to the
// shared pool otherwise. A grant claims an entry the same way when it is given, and the granted
// request later takes the claim over. Room is registered and counts claims, not just entries in use.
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

    input logic  rel_valid,
    input pool_e rel_pool,

    input  logic  hold_want,
    output logic  hold_take,
    output pool_e hold_pool,

    output logic [NUM_RPOOLS-1:0] room,
    output logic [ TRK_CNT_W-1:0] used     [ NUM_POOLS],
    output logic [ TRK_CNT_W-1:0] grant_rsv[NUM_RPOOLS],
    output logic [ TRK_CNT_W-1:0] grant_shr[NUM_RPOOLS]
);

  localparam int unsigned SUM_W = TRK_CNT_W + 2;

  logic [TRK_CNT_W-1:0] used_q[NUM_POOLS];
  logic [TRK_CNT_W-1:0] used_n[NUM_POOLS];
  logic [TRK_CNT_W-1:0] rsv_q[NUM_RPOOLS];
  logic [TRK_CNT_W-1:0] rsv_n[NUM_RPOOLS];
  logic [TRK_CNT_W-1:0] shr_q[NUM_RPOOLS];
  logic [TRK_CNT_W-1:0] shr_n[NUM_RPOOLS];
  logic [NUM_RPOOLS-1:0] room_q;
  logic [NUM_RPOOLS-1:0] room_n;
  logic [SUM_W-1:0] shared_claim_n;
  logic [SUM_W-1:0] shared_claim_q;
  logic evict_room;
  logic shared_room;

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

  // Charge of this cycle's allocation, from the claims at the start of the cycle
  always_comb begin
    alloc_pool = POOL_SHARED;
    if (alloc_granted) begin
      if (rsv_q[alloc_rpool] != '0) begin
        alloc_pool = own_pool(alloc_rpool);
      end
    end else if (used_q[own_pool(alloc_rpool)] + rsv_q[alloc_rpool] < own_size(alloc_rpool)) begin
      alloc_pool = own_pool(alloc_rpool);
    end
  end

  // Eviction hold. This cycle's allocation and grant are counted as shared charges and its
  // release is left out, so the check needs only registered counts and two request bits.
  always_comb begin
    shared_claim_q = SUM_W'(used_q[POOL_SHARED]);
    for (int p = 0; p < NUM_RPOOLS; p++) begin
      shared_claim_q = shared_claim_q + SUM_W'(shr_q[p]);
    end
  end

  assign evict_room = (used_q[POOL_EVICT] < TRK_CNT_W'(RSV_EVICT));
  assign shared_room = (shared_claim_q + SUM_W'(alloc_valid) + SUM_W'(grant_valid)
      < SUM_W'(POOL_SHARED_SIZE));
  assign hold_take = hold_want && (evict_room || shared_room);
  assign hold_pool = evict_room ? POOL_EVICT : POOL_SHARED;

  // Release, then allocation, then grant, then hold
  always_comb begin
    used_n = used_q;
    rsv_n  = rsv_q;
    shr_n  = shr_q;

    if (rel_valid) begin
      used_n[rel_pool] = used_n[rel_pool] - 1'b1;
    end

    if (alloc_valid) begin
      used_n[alloc_pool] = used_n[alloc_pool] + 1'b1;
      if (alloc_granted) begin
        if (alloc_pool == POOL_SHARED) begin
          shr_n[alloc_rpool] = shr_n[alloc_rpool] - 1'b1;
        end else begin
          rsv_n[alloc_rpool] = rsv_n[alloc_rpool] - 1'b1;
        end
      end
    end

    if (grant_valid) begin
      if (used_n[own_pool(grant_rpool)] + rsv_n[grant_rpool] < own_size(grant_rpool)) begin
        rsv_n[grant_rpool] = rsv_n[grant_rpool] + 1'b1;
      end else begin
        shr_n[grant_rpool] = shr_n[grant_rpool] + 1'b1;
      end
    end

    if (hold_take) begin
      used_n[hold_pool] = used_n[hold_pool] + 1'b1;
    end
  end

  // Room for the next cycle.
  // The last shared entry is held back because the ingress may admit a request of one pool
  // and grant a credit of another in the same cycle, both from the same room value.
  always_comb begin
    shared_claim_n = SUM_W'(used_n[POOL_SHARED]);
    for (int p = 0; p < NUM_RPOOLS; p++) begin
      shared_claim_n = shared_claim_n + SUM_W'(shr_n[p]);
    end
    for (int p = 0; p < NUM_RPOOLS; p++) begin
      room_n[p] = (used_n[own_pool(req_pool_e'(p))] + rsv_n[p] < own_size(req_pool_e'(p))) ||
          (shared_claim_n < SUM_W'(POOL_SHARED_SIZE - 1));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '{default: '0};
      rsv_q  <= '{default: '0};
      shr_q  <= '{default: '0};
      room_q <= '1;
    end else begin
      used_q <= used_n;
      rsv_q  <= rsv_n;
      shr_q  <= shr_n;
      room_q <= room_n;
    end
  end

  assign room      = room_q;
  assign used      = used_q;
  assign grant_rsv = rsv_q;
  assign grant_shr = shr_q;

endmodule
