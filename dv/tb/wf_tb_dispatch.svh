// Test dispatch, placed at the end of every test module. OWNED is true when the module knows the
// test named on the command line.
`ifndef WF_TB_DISPATCH
`define WF_TB_DISPATCH(OWNED) \
  initial begin \
    string reason; \
    wait (tb_test_started); \
    if (OWNED) begin \
      tb_test_owners++; \
      run(tb_test_name, reason); \
      tb_test_end(reason); \
    end \
  end
`endif
