// SECDED decoder, corrects one bit and flags two
module wf_secded_dec
  import wf_secded_pkg::*;
#(
    parameter int unsigned DATA_W = 45,
    localparam int unsigned R = hamming_bits(DATA_W),
    localparam int unsigned ECC_W = R + 1
) (
    input  logic [DATA_W+ECC_W-1:0] code_in,
    output logic [       DATA_W-1:0] data_out,
    output logic                     single_err,
    output logic                     double_err
);

  logic [DATA_W-1:0] data;
  logic [R-1:0] check_stored;
  logic [R-1:0] syndrome;
  logic parity_err;

  assign data         = code_in[DATA_W-1:0];
  assign check_stored = code_in[DATA_W+R-1:DATA_W];
  assign parity_err   = ^code_in;

  for (genvar i = 0; i < R; i++) begin : g_syndrome
    logic [DATA_W-1:0] mask;
    for (genvar j = 0; j < DATA_W; j++) begin : g_bit
      assign mask[j] = data_pos(j)[i];
    end
    assign syndrome[i] = (^(data & mask)) ^ check_stored[i];
  end

  for (genvar j = 0; j < DATA_W; j++) begin : g_correct
    assign data_out[j] = data[j] ^ (parity_err && (syndrome == R'(data_pos(j))));
  end

  assign single_err = parity_err;
  assign double_err = !parity_err && (syndrome != '0);

endmodule
