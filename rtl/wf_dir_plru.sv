// Way choice and pseudo-LRU update for one set of WAYS ways.
// The tree has WAYS-1 nodes numbered in preorder. A node over n ways gives its lower half the
// lower n/2 ways (rounded down), so 12 ways split 6|6, then 3|3, then 1|2, and 8 ways give a
// balanced tree. A node bit of 1 sends the next victim to its upper half. The victim is the
// lowest invalid way that is not busy, else the tree walk over the ways that are not busy,
// turning away from a half with no such way.
module wf_dir_plru #(
    parameter  int unsigned WAYS  = wf_pkg::SF_WAYS,
    localparam int unsigned NODES = WAYS - 1,
    localparam int unsigned WAY_W = $clog2(WAYS)
) (
    input  logic [NODES-1:0] plru,
    input  logic [ WAYS-1:0] valid,
    input  logic [ WAYS-1:0] busy,
    output logic             victim_valid,
    output logic [WAY_W-1:0] victim_way,
    output logic             victim_free,
    input  logic [WAY_W-1:0] touch_way,
    output logic [NODES-1:0] plru_touched
);

  typedef logic [NODES-1:0][WAY_W-1:0] node_ways_t;

  localparam int unsigned BoundLo = 0;
  localparam int unsigned BoundMid = 1;
  localparam int unsigned BoundHi = 2;

  // Way ranges of the preorder nodes. Each node is found by walking down from the root and
  // skipping a lower subtree (its ways less one nodes) when the node lies beyond it.
  function automatic node_ways_t node_bounds(int unsigned which);
    int unsigned lo;
    int unsigned hi;
    int unsigned index;
    int unsigned half;
    node_ways_t  bounds;
    for (int unsigned node = 0; node < NODES; node++) begin
      lo    = 0;
      hi    = WAYS - 1;
      index = 0;
      for (int unsigned depth = 0; depth < WAYS; depth++) begin
        if (index != node) begin
          half = (hi - lo + 1) / 2;
          if (node < index + half) begin
            index = index + 1;
            hi    = lo + half - 1;
          end else begin
            index = index + half;
            lo    = lo + half;
          end
        end
      end
      half = (hi - lo + 1) / 2;
      if (which == BoundLo) begin
        bounds[node] = WAY_W'(lo);
      end else if (which == BoundMid) begin
        bounds[node] = WAY_W'(lo + half - 1);
      end else begin
        bounds[node] = WAY_W'(hi);
      end
    end
    return bounds;
  endfunction

  // Node n covers ways NodeLo..NodeHi, its lower half ends at NodeMid
  localparam node_ways_t NodeLo = node_bounds(BoundLo);
  localparam node_ways_t NodeMid = node_bounds(BoundMid);
  localparam node_ways_t NodeHi = node_bounds(BoundHi);

  logic [ WAYS-1:0] free_way;
  logic [ WAYS-1:0] candidate;
  logic [ WAYS-1:0] first_free;
  logic [ WAYS-1:0] tree_pick;
  logic [ WAYS-1:0] pick;
  logic [NODES-1:0] any_lower;
  logic [NODES-1:0] any_upper;
  logic [NODES-1:0] go_lower;

  assign free_way  = ~valid & ~busy;
  assign candidate = ~busy;

  // Lowest free way
  always_comb begin
    first_free = '0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      first_free[way] = free_way[way] && ((free_way & ((WAYS'(1) << way) - 1'b1)) == '0);
    end
  end

  // Tree walk, evaluated for every way in parallel
  always_comb begin
    for (int unsigned node = 0; node < NODES; node++) begin
      any_lower[node] = 1'b0;
      any_upper[node] = 1'b0;
      for (int unsigned way = 0; way < WAYS; way++) begin
        if ((way >= NodeLo[node]) && (way <= NodeMid[node])) begin
          any_lower[node] = any_lower[node] | candidate[way];
        end
        if ((way > NodeMid[node]) && (way <= NodeHi[node])) begin
          any_upper[node] = any_upper[node] | candidate[way];
        end
      end
      go_lower[node] = any_lower[node] && (!plru[node] || !any_upper[node]);
    end
    for (int unsigned way = 0; way < WAYS; way++) begin
      tree_pick[way] = candidate[way];
      for (int unsigned node = 0; node < NODES; node++) begin
        if ((way >= NodeLo[node]) && (way <= NodeHi[node])) begin
          tree_pick[way] = tree_pick[way] && (go_lower[node] == (way <= NodeMid[node]));
        end
      end
    end
  end

  assign victim_free  = (free_way != '0);
  assign pick         = victim_free ? first_free : tree_pick;
  assign victim_valid = (candidate != '0);

  always_comb begin
    victim_way = '0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (pick[way]) begin
        victim_way = victim_way | WAY_W'(way);
      end
    end
  end

  // Touch: every node on the way's path turns away from it
  always_comb begin
    plru_touched = plru;
    for (int unsigned node = 0; node < NODES; node++) begin
      if ((touch_way >= NodeLo[node]) && (touch_way <= NodeHi[node])) begin
        plru_touched[node] = (touch_way <= NodeMid[node]);
      end
    end
  end

endmodule
