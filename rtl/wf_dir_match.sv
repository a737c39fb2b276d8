// D2 tag compare. The row of this lookup and the row that the lookup just ahead writes in D3 are
// compared on their own, and the result of the one that holds the set's newest copy is chosen
// late, which keeps the D3 merge off the compare path.
module wf_dir_match
  import wf_pkg::*;
#(
    parameter type entry_t = sf_entry_t,
    parameter type tag_t = sf_tag_t,
    parameter int unsigned WAYS = SF_WAYS,
    parameter int unsigned WAY_W = SF_WAY_W
) (
    input tag_t tag,
    input logic ahead_same_set,
    input logic ahead_write,

    input entry_t      [WAYS-1:0] own_entry,
    input sf_rowmeta_t            own_meta,
    input logic                   own_single_err,
    input logic        [WAYS-1:0] own_entry_double_err,
    input logic                   own_meta_double_err,
    input entry_t      [WAYS-1:0] ahead_entry,
    input sf_rowmeta_t            ahead_meta,

    output logic                    use_ahead,
    output entry_t      [ WAYS-1:0] row_entry,
    output sf_rowmeta_t             row_meta,
    output logic        [ WAYS-1:0] way_valid,
    output logic        [ WAYS-1:0] match,
    output logic        [ WAYS-1:0] ue_way,
    output logic                    ue_meta,
    output logic                    ce,
    output logic                    ue,
    output logic                    hit,
    output logic        [WAY_W-1:0] hit_way,
    output entry_t                  hit_entry
);

  logic [WAYS-1:0] valid_ahead;
  logic [WAYS-1:0] match_ahead;
  logic [WAYS-1:0] valid_own;
  logic [WAYS-1:0] match_own;

  assign use_ahead = ahead_same_set && ahead_write;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      valid_ahead[way] = (ahead_entry[way].state != DIR_I);
      match_ahead[way] = valid_ahead[way] && (ahead_entry[way].tag == tag);
      valid_own[way]   = (own_entry[way].state != DIR_I) && !own_entry_double_err[way];
      match_own[way]   = valid_own[way] && (own_entry[way].tag == tag);
    end
  end

  assign row_entry = use_ahead ? ahead_entry : own_entry;
  assign row_meta  = use_ahead ? ahead_meta : own_meta;
  assign way_valid = use_ahead ? valid_ahead : valid_own;
  assign match     = use_ahead ? match_ahead : match_own;

  // RAM errors count only when the RAM copy is the one used
  assign ue_way    = use_ahead ? '0 : own_entry_double_err;
  assign ue_meta   = !use_ahead && own_meta_double_err;
  assign ce        = !use_ahead && own_single_err;
  assign ue        = (ue_way != '0) || ue_meta;

  // Hit
  assign hit       = (match != '0);
  always_comb begin
    hit_way   = '0;
    hit_entry = '0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (match[way]) begin
        hit_way   = hit_way | WAY_W'(way);
        hit_entry = hit_entry | row_entry[way];
      end
    end
  end

endmodule
