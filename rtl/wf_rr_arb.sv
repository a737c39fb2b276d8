// Round-robin arbiter, grant is combinational, pointer moves on advance
module wf_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    output logic [N-1:0] grant,
    output logic         grant_valid,
    input  logic         advance
);

  logic [N-1:0] mask_q;
  logic [N-1:0] req_masked;
  logic [N-1:0] grant_masked;
  logic [N-1:0] grant_plain;

  assign req_masked   = req & mask_q;
  assign grant_masked = req_masked & ~(req_masked - 1'b1);
  assign grant_plain  = req & ~(req - 1'b1);
  assign grant        = (req_masked != '0) ? grant_masked : grant_plain;
  assign grant_valid  = (req != '0);

  // Mask keeps requesters above the last winner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && grant_valid) begin
      mask_q <= ~((grant << 1) - 1'b1);
    end
  end

endmodule
