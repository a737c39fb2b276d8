// Way choice and pseudo-LRU update for one 12-way set.
// The tree has 11 nodes: the root splits 6|6, each half splits 3|3 and each three splits 1|2.
// A node bit of 1 sends the next victim to its upper half. The victim is the lowest invalid way
// that is not busy, else the tree walk over the ways that are not busy, turning away from a half
// with no such way.
module wf_dir_plru
  import wf_pkg::*;
(
    input  logic        [SF_PLRU_W-1:0] plru,
    input  sf_way_vec_t                 valid,
    input  sf_way_vec_t                 busy,
    output logic                        victim_valid,
    output sf_way_t                     victim_way,
    output logic                        victim_free,
    input  sf_way_t                     touch_way,
    output logic        [SF_PLRU_W-1:0] plru_touched
);

  // Node ranges: node n covers ways NODE_LO..NODE_HI, its lower half ends at NODE_MID
  localparam int unsigned NodeLo[SF_PLRU_W] = '{0, 0, 0, 1, 3, 4, 6, 6, 7, 9, 10};
  localparam int unsigned NodeMid[SF_PLRU_W] = '{5, 2, 0, 1, 3, 4, 8, 6, 7, 9, 10};
  localparam int unsigned NodeHi[SF_PLRU_W] = '{11, 5, 2, 2, 5, 5, 11, 8, 8, 11, 11};

  sf_way_vec_t                 free_way;
  sf_way_vec_t                 candidate;
  sf_way_vec_t                 first_free;
  sf_way_vec_t                 tree_pick;
  sf_way_vec_t                 pick;
  logic        [SF_PLRU_W-1:0] any_lower;
  logic        [SF_PLRU_W-1:0] any_upper;
  logic        [SF_PLRU_W-1:0] go_lower;

  assign free_way  = ~valid & ~busy;
  assign candidate = ~busy;

  // Lowest free way
  always_comb begin
    first_free = '0;
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      first_free[way] = free_way[way] && ((free_way & ((sf_way_vec_t'(1) << way) - 1'b1)) == '0);
    end
  end

  // Tree walk, evaluated for every way in parallel
  always_comb begin
    for (int unsigned node = 0; node < SF_PLRU_W; node++) begin
      any_lower[node] = 1'b0;
      any_upper[node] = 1'b0;
      for (int unsigned way = 0; way < SF_WAYS; way++) begin
        if ((way >= NodeLo[node]) && (way <= NodeMid[node])) begin
          any_lower[node] = any_lower[node] | candidate[way];
        end
        if ((way > NodeMid[node]) && (way <= NodeHi[node])) begin
          any_upper[node] = any_upper[node] | candidate[way];
        end
      end
      go_lower[node] = any_lower[node] && (!plru[node] || !any_upper[node]);
    end
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      tree_pick[way] = candidate[way];
      for (int unsigned node = 0; node < SF_PLRU_W; node++) begin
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
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      if (pick[way]) begin
        victim_way = victim_way | sf_way_t'(way);
      end
    end
  end

  // Touch: every node on the way's path turns away from it
  always_comb begin
    plru_touched = plru;
    for (int unsigned node = 0; node < SF_PLRU_W; node++) begin
      if ((touch_way >= sf_way_t'(NodeLo[node])) && (touch_way <= sf_way_t'(NodeHi[node]))) begin
        plru_touched[node] = (touch_way <= sf_way_t'(NodeMid[node]));
      end
    end
  end

endmodule
