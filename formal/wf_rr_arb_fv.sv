// Formal harness for wf_rr_arb: one-hot grant to a requester, and a bound on the wait
module wf_rr_arb_fv #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = $clog2(N),
    localparam int unsigned WAIT_W = $clog2(N + 1)
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance
);

  logic [N-1:0] grant;
  logic         grant_valid;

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

  // Start in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // One grant, to a requester, whenever anyone requests
  a_onehot :
  assert property (@(posedge clk) (grant & (grant - 1'b1)) == '0);
  a_to_requester :
  assert property (@(posedge clk) (grant & ~req) == '0);
  a_valid :
  assert property (@(posedge clk) grant_valid == (req != '0));
  a_granted :
  assert property (@(posedge clk) grant_valid == (grant != '0));

  // A watched requester that keeps requesting sees at most N-1 grants to others
  // The watched index has no reset and no initial value, so the solver picks it once
  logic [ IDX_W-1:0] watch;
  logic [WAIT_W-1:0] wait_q;
  logic              watch_req;
  logic              watch_served;
  logic              other_served;

  m_watch_range :
  assume property (@(posedge clk) int'(watch) < N);

  assign watch_req    = req[watch];
  assign watch_served = advance && grant[watch];
  assign other_served = advance && grant_valid && !grant[watch];

  always_ff @(posedge clk) begin
    watch <= watch;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (!watch_req || watch_served) begin
      wait_q <= '0;
    end else if (other_served) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  a_wait_bound :
  assert property (@(posedge clk) wait_q < WAIT_W'(N));

  // Reached: the longest wait, N-1 grants to others
  c_longest_wait :
  cover property (@(posedge clk) rst_n && (wait_q == WAIT_W'(N - 1)));

endmodule
