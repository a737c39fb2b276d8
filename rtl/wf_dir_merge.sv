// D1 row merge: the newest queued copy of the set if there is one, else the checked RAM row
module wf_dir_merge
  import wf_pkg::*;
#(
    parameter type entry_t = sf_entry_t,
    parameter int unsigned WAYS = SF_WAYS,
    parameter int unsigned WAY_ECC_W = SF_ENTRY_ECC_W,
    localparam int unsigned WAY_DATA_W = $bits(entry_t),
    localparam int unsigned ENTRY_W = WAY_DATA_W + WAY_ECC_W,
    localparam int unsigned USED_W = WAYS * ENTRY_W + SF_ROWMETA_W
) (
    input logic [       USED_W-1:0] ram_code,
    input logic                     queued,
    input logic [SF_ROW_USED_W-1:0] queued_code,

    output entry_t      [WAYS-1:0] entry,
    output sf_rowmeta_t            meta,
    output logic                   single_err,
    output logic        [WAYS-1:0] entry_double_err,
    output logic                   meta_double_err
);

  entry_t      [WAYS-1:0] ram_entry;
  sf_rowmeta_t            ram_meta;
  logic                   ram_single_err;
  logic        [WAYS-1:0] ram_entry_double_err;
  logic                   ram_meta_double_err;
  entry_t      [WAYS-1:0] queued_entry;
  sf_rowmeta_t            queued_meta;

  wf_dir_row_dec #(
      .WAYS      (WAYS),
      .WAY_DATA_W(WAY_DATA_W),
      .WAY_ECC_W (WAY_ECC_W)
  ) u_ram_dec (
      .code            (ram_code),
      .entry           (ram_entry),
      .meta            (ram_meta),
      .single_err      (ram_single_err),
      .entry_double_err(ram_entry_double_err),
      .meta_double_err (ram_meta_double_err)
  );

  // Queued rows were encoded from clean data, so their data bits are taken without a check
  for (genvar way = 0; way < WAYS; way++) begin : g_queued_way
    assign queued_entry[way] = queued_code[way*ENTRY_W+:WAY_DATA_W];
  end
  assign queued_meta      = queued_code[WAYS*ENTRY_W+:SF_ROWMETA_DATA_W];

  // RAM errors count only when the RAM copy is the one taken
  assign entry            = queued ? queued_entry : ram_entry;
  assign meta             = queued ? queued_meta : ram_meta;
  assign single_err       = !queued && ram_single_err;
  assign entry_double_err = queued ? '0 : ram_entry_double_err;
  assign meta_double_err  = !queued && ram_meta_double_err;

  // Check bits of queued copies are not read, and the SF-sized queue has spare bits in MD
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  assign unused_bits = ^queued_code;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
