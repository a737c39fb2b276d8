// Assertions for every wf_rr_arb
// The disable iff samples the asynchronous reset on the clock
/* verilator lint_off SYNCASYNCNET */
module wf_rr_arb_chk #(
    parameter int unsigned N = 4,
    localparam int unsigned WAIT_W = $clog2(N + 1)
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic [N-1:0] grant,
    input logic         grant_valid,
    input logic         advance
);

  // One grant, to a requester, whenever anyone requests
  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_to_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);
  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (req != '0));
  a_granted :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> grant != '0);

  // A requester that keeps requesting sees at most N-1 grants to others before its own
  for (genvar index = 0; index < N; index++) begin : g_wait
    logic [WAIT_W-1:0] wait_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= '0;
      end else if (!req[index] || (advance && grant[index])) begin
        wait_q <= '0;
      end else if (advance && grant_valid) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        req[index] && advance && grant_valid && !grant[index] |-> wait_q < WAIT_W'(N - 1));
  end

endmodule

bind wf_rr_arb wf_rr_arb_chk #(
    .N(N)
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .grant      (grant),
    .grant_valid(grant_valid),
    .advance    (advance)
);
