// SECDED encoding of one directory row: WAYS way entries and the row metadata
module wf_dir_row_enc
  import wf_pkg::*;
#(
    parameter  int unsigned WAYS    = SF_WAYS,
    parameter  int unsigned WAY_DATA_W  = SF_ENTRY_DATA_W,
    parameter  int unsigned WAY_ECC_W   = SF_ENTRY_ECC_W,
    localparam int unsigned ENTRY_W = WAY_DATA_W + WAY_ECC_W,
    localparam int unsigned USED_W  = WAYS * ENTRY_W + SF_ROWMETA_W
) (
    input  logic        [  WAYS-1:0][WAY_DATA_W-1:0] entry,
    input  sf_rowmeta_t                              meta,
    output logic        [USED_W-1:0]                 code
);

  for (genvar way = 0; way < WAYS; way++) begin : g_way
    wf_secded_enc #(
        .DATA_W(WAY_DATA_W)
    ) u_enc (
        .data_in (entry[way]),
        .code_out(code[way*ENTRY_W+:ENTRY_W])
    );
  end

  wf_secded_enc #(
      .DATA_W(SF_ROWMETA_DATA_W)
  ) u_meta_enc (
      .data_in (meta),
      .code_out(code[WAYS*ENTRY_W+:SF_ROWMETA_W])
  );

endmodule
