// SECDED encoding of one directory-cache row: eight way entries and the row metadata
module wf_dcache_row_enc
  import wf_pkg::*;
(
    input  md_entry_t   [      MD_WAYS-1:0] entry,
    input  sf_rowmeta_t                     meta,
    output logic        [MD_ROW_USED_W-1:0] code
);

  for (genvar way = 0; way < MD_WAYS; way++) begin : g_way
    wf_secded_enc #(
        .DATA_W(MD_ENTRY_DATA_W)
    ) u_enc (
        .data_in (entry[way]),
        .code_out(code[way*MD_ENTRY_W+:MD_ENTRY_W])
    );
  end

  wf_secded_enc #(
      .DATA_W(SF_ROWMETA_DATA_W)
  ) u_meta_enc (
      .data_in (meta),
      .code_out(code[MD_WAYS*MD_ENTRY_W+:SF_ROWMETA_W])
  );

endmodule
