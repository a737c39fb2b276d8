// SECDED check and correction of one directory-cache row: eight way entries and the row metadata
module wf_dcache_row_dec
  import wf_pkg::*;
(
    input  logic        [MD_ROW_USED_W-1:0] code,
    output md_entry_t   [      MD_WAYS-1:0] entry,
    output sf_rowmeta_t                     meta,
    output logic                            single_err,
    output md_way_vec_t                     entry_double_err,
    output logic                            meta_double_err
);

  md_way_vec_t entry_single_err;
  logic        meta_single_err;

  for (genvar way = 0; way < MD_WAYS; way++) begin : g_way
    wf_secded_dec #(
        .DATA_W(MD_ENTRY_DATA_W)
    ) u_dec (
        .code_in   (code[way*MD_ENTRY_W+:MD_ENTRY_W]),
        .data_out  (entry[way]),
        .single_err(entry_single_err[way]),
        .double_err(entry_double_err[way])
    );
  end

  wf_secded_dec #(
      .DATA_W(SF_ROWMETA_DATA_W)
  ) u_meta_dec (
      .code_in   (code[MD_WAYS*MD_ENTRY_W+:SF_ROWMETA_W]),
      .data_out  (meta),
      .single_err(meta_single_err),
      .double_err(meta_double_err)
  );

  assign single_err = (entry_single_err != '0) || meta_single_err;

endmodule
