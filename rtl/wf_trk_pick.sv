// Round-robin pick of one tracker entry, with the winner's index
module wf_trk_pick #(
    parameter int unsigned N = 128,
    localparam int unsigned ID_W = $clog2(N)
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic [   N-1:0] req,
    input  logic            advance,
    output logic [   N-1:0] grant,
    output logic            grant_valid,
    output logic [ID_W-1:0] grant_id
);

  wf_rr_arb #(
      .N(N)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .grant      (grant),
      .grant_valid(grant_valid),
      .advance    (advance)
  );

  // One-hot to index
  always_comb begin
    grant_id = '0;
    for (int i = 0; i < N; i++) begin
      grant_id = grant_id | (grant[i] ? ID_W'(i) : '0);
    end
  end

endmodule
