// SECDED encoder, code = {overall parity, Hamming checks, data}
module wf_secded_enc
  import wf_secded_pkg::*;
#(
    parameter int unsigned DATA_W = 45,
    localparam int unsigned R = hamming_bits(DATA_W),
    localparam int unsigned ECC_W = R + 1
) (
    input  logic [       DATA_W-1:0] data_in,
    output logic [DATA_W+ECC_W-1:0] code_out
);

  logic [R-1:0] check;

  for (genvar i = 0; i < R; i++) begin : g_check
    logic [DATA_W-1:0] mask;
    for (genvar j = 0; j < DATA_W; j++) begin : g_bit
      assign mask[j] = data_pos(j)[i];
    end
    assign check[i] = ^(data_in & mask);
  end

  assign code_out = {(^data_in) ^ (^check), check, data_in};

endmodule
