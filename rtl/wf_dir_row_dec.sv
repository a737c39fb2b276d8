// SECDED check and correction of one directory row: WAYS way entries and the row metadata
module wf_dir_row_dec
  import wf_pkg::*;
#(
    parameter  int unsigned WAYS    = SF_WAYS,
    parameter  int unsigned WAY_DATA_W  = SF_ENTRY_DATA_W,
    parameter  int unsigned WAY_ECC_W   = SF_ENTRY_ECC_W,
    localparam int unsigned ENTRY_W = WAY_DATA_W + WAY_ECC_W,
    localparam int unsigned USED_W  = WAYS * ENTRY_W + SF_ROWMETA_W
) (
    input  logic        [USED_W-1:0]                 code,
    output logic        [  WAYS-1:0][WAY_DATA_W-1:0] entry,
    output sf_rowmeta_t                              meta,
    output logic                                     single_err,
    output logic        [  WAYS-1:0]                 entry_double_err,
    output logic                                     meta_double_err
);

  logic [WAYS-1:0] entry_single_err;
  logic            meta_single_err;

  for (genvar way = 0; way < WAYS; way++) begin : g_way
    wf_secded_dec #(
        .DATA_W(WAY_DATA_W)
    ) u_dec (
        .code_in   (code[way*ENTRY_W+:ENTRY_W]),
        .data_out  (entry[way]),
        .single_err(entry_single_err[way]),
        .double_err(entry_double_err[way])
    );
  end

  wf_secded_dec #(
      .DATA_W(SF_ROWMETA_DATA_W)
  ) u_meta_dec (
      .code_in   (code[WAYS*ENTRY_W+:SF_ROWMETA_W]),
      .data_out  (meta),
      .single_err(meta_single_err),
      .double_err(meta_double_err)
  );

  assign single_err = (entry_single_err != '0) || meta_single_err;

endmodule
