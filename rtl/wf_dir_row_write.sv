// New directory row: built in D2 from the merged row, registered into D3 and encoded there for
// the write queue. The D3 copy is also the row that the next lookup of the set merges in D2.
module wf_dir_row_write
  import wf_pkg::*;
#(
    parameter type entry_t = sf_entry_t,
    parameter int unsigned WAYS = SF_WAYS,
    parameter int unsigned WAY_W = SF_WAY_W,
    parameter int unsigned WAY_ECC_W = SF_ENTRY_ECC_W,
    localparam int unsigned WAY_DATA_W = $bits(entry_t),
    localparam int unsigned USED_W = WAYS * (WAY_DATA_W + WAY_ECC_W) + SF_ROWMETA_W
) (
    input logic clk,

    // D2
    input logic                   load,
    input entry_t [     WAYS-1:0] row_entry,
    input logic   [     WAYS-1:0] ue_way,
    input logic                   install,
    input logic   [    WAY_W-1:0] way,
    input entry_t                 install_entry,
    input logic                   degraded,
    input logic                   touch,
    input logic   [SF_PLRU_W-1:0] plru_base,
    input logic   [SF_PLRU_W-1:0] plru_touched,

    // D3
    output entry_t      [  WAYS-1:0] entry_d3,
    output sf_rowmeta_t              meta_d3,
    output logic        [USED_W-1:0] code_d3
);

  entry_t      [WAYS-1:0] new_entry;
  sf_rowmeta_t            new_meta;

  // Written whole: the installed way, lost ways cleared, the others as merged
  always_comb begin
    for (int unsigned way_idx = 0; way_idx < WAYS; way_idx++) begin
      if (install && (way == WAY_W'(way_idx))) begin
        new_entry[way_idx] = install_entry;
      end else if (ue_way[way_idx]) begin
        new_entry[way_idx] = '0;
      end else begin
        new_entry[way_idx] = row_entry[way_idx];
      end
    end
  end

  assign new_meta = '{degraded: degraded, plru: touch ? plru_touched : plru_base};

  always_ff @(posedge clk) begin
    if (load) begin
      entry_d3 <= new_entry;
      meta_d3  <= new_meta;
    end
  end

  wf_dir_row_enc #(
      .WAYS      (WAYS),
      .WAY_DATA_W(WAY_DATA_W),
      .WAY_ECC_W (WAY_ECC_W)
  ) u_enc (
      .entry(entry_d3),
      .meta (meta_d3),
      .code (code_d3)
  );

endmodule
