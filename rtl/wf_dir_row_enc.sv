// SECDED encoding of one directory row: twelve way entries and the row metadata
module wf_dir_row_enc
  import wf_pkg::*;
(
    input  sf_entry_t   [      SF_WAYS-1:0] entry,
    input  sf_rowmeta_t                     meta,
    output logic        [SF_ROW_USED_W-1:0] code
);

  for (genvar way = 0; way < SF_WAYS; way++) begin : g_way
    wf_secded_enc #(
        .DATA_W(SF_ENTRY_DATA_W)
    ) u_enc (
        .data_in (entry[way]),
        .code_out(code[way*SF_ENTRY_W+:SF_ENTRY_W])
    );
  end

  wf_secded_enc #(
      .DATA_W(SF_ROWMETA_DATA_W)
  ) u_meta_enc (
      .data_in (meta),
      .code_out(code[SF_WAYS*SF_ENTRY_W+:SF_ROWMETA_W])
  );

endmodule
