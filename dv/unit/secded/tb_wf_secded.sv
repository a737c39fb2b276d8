// SECDED encoder and decoder against every single flip and random double flips
module tb_wf_secded;
  localparam int unsigned DATA_W = 45;
  localparam int unsigned ECC_W = wf_secded_pkg::ecc_width(DATA_W);
  localparam int unsigned CODE_W = DATA_W + ECC_W;

  logic [DATA_W-1:0] data;
  logic [DATA_W-1:0] data_out;
  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] code_bad;
  logic single_err;
  logic double_err;
  int passed = 0;
  int failed = 0;

  wf_secded_enc #(.DATA_W(DATA_W)) u_enc (
      .data_in (data),
      .code_out(code)
  );

  wf_secded_dec #(.DATA_W(DATA_W)) u_dec (
      .code_in   (code_bad),
      .data_out  (data_out),
      .single_err(single_err),
      .double_err(double_err)
  );

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s data=%h code=%h", what, data, code_bad);
    end
  endtask

  initial begin
    int unsigned first;
    int unsigned second;
    check(ECC_W == 7, "check width of a 45-bit entry");
    data = '0;
    #1;
    check(code == '0, "zero data encodes to zero, so cleared memory decodes clean");
    for (int trial = 0; trial < 1000; trial++) begin
      data = {$urandom, $urandom};
      #1;
      code_bad = code;
      #1;
      check(!single_err && !double_err && data_out == data, "clean word");
      for (int bit_index = 0; bit_index < CODE_W; bit_index++) begin
        code_bad = code;
        code_bad[bit_index] ^= 1'b1;
        #1;
        check(single_err && !double_err && data_out == data, "single flip corrected");
      end
      first = $urandom_range(CODE_W - 1);
      second = (first + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
      code_bad = code;
      code_bad[first] ^= 1'b1;
      code_bad[second] ^= 1'b1;
      #1;
      check(!single_err && double_err, "double flip detected");
    end
    $display("secded: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "secded failed");
    end
    $finish;
  end
endmodule
