// Formal harness for wf_credit_cnt against a wide count of credits given and spent
module wf_credit_cnt_fv #(
    parameter int unsigned W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic credit_in,
    input logic credit_take
);

  localparam logic [W-1:0] MAX = '1;

  logic [W-1:0] count;
  logic         avail;

  wf_credit_cnt #(
      .W(W)
  ) u_credit (
      .clk        (clk),
      .rst_n      (rst_n),
      .credit_in  (credit_in),
      .credit_take(credit_take),
      .count      (count),
      .avail      (avail)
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

  // Users spend only a credit they hold, and the sender never gives more than the counter holds
  m_take_avail :
  assume property (@(posedge clk) !credit_take || avail);
  m_in_room :
  assume property (@(posedge clk) !credit_in || credit_take || (count != MAX));

  // Credits given less credits spent, two bits wider so that a wrap would show
  logic [W+1:0] model_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q <= '0;
    end else begin
      model_q <= model_q + (W + 2)'(credit_in) - (W + 2)'(credit_take);
    end
  end

  // No credit created or lost, and the count stays in range
  a_count :
  assert property (@(posedge clk) {2'b00, count} == model_q);
  a_count_max :
  assert property (@(posedge clk) model_q <= (W + 2)'(MAX));
  a_avail :
  assert property (@(posedge clk) avail == (model_q != '0));

  // Reached: the counter full, and a credit given and one spent in the same cycle
  c_full :
  cover property (@(posedge clk) rst_n && (count == MAX) && credit_in && credit_take);

endmodule
