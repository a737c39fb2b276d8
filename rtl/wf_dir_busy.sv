// Busy-way table: the (set, way) each tracker entry took at D3, held until its completion.
// D1 compares every entry against its set to build the busy mask, and a completion reports
// the set it frees so parked lookups of that set can be woken.
module wf_dir_busy
  import wf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    take_valid,
    input trk_id_t take_id,
    input sf_set_t take_set,
    input sf_way_t take_way,

    input  logic    cmpl_valid,
    input  trk_id_t cmpl_id,
    output logic    cmpl_hit,
    output sf_set_t cmpl_set,

    input  sf_set_t     look_set,
    output sf_way_vec_t look_busy
);

  logic    [TRK_ENTRIES-1:0] valid_q;
  sf_set_t [TRK_ENTRIES-1:0] set_q;
  sf_way_t [TRK_ENTRIES-1:0] way_q;

  for (genvar entry = 0; entry < TRK_ENTRIES; entry++) begin : g_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[entry] <= 1'b0;
      end else if (take_valid && (take_id == TRK_ID_W'(entry))) begin
        valid_q[entry] <= 1'b1;
      end else if (cmpl_valid && (cmpl_id == TRK_ID_W'(entry))) begin
        valid_q[entry] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (take_valid && (take_id == TRK_ID_W'(entry))) begin
        set_q[entry] <= take_set;
        way_q[entry] <= take_way;
      end
    end
  end

  // Busy mask of one set
  always_comb begin
    look_busy = '0;
    for (int unsigned entry = 0; entry < TRK_ENTRIES; entry++) begin
      for (int unsigned way = 0; way < SF_WAYS; way++) begin
        look_busy[way] = look_busy[way]
            | (valid_q[entry] && (set_q[entry] == look_set) && (way_q[entry] == sf_way_t'(way)));
      end
    end
  end

  // Set freed by a completion
  assign cmpl_hit = cmpl_valid && valid_q[cmpl_id];
  assign cmpl_set = set_q[cmpl_id];

endmodule
