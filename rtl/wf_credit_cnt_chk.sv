// Assertions for every wf_credit_cnt, against a count of credits given and spent
// The disable iff samples the asynchronous reset on the clock
/* verilator lint_off SYNCASYNCNET */
module wf_credit_cnt_chk #(
    parameter int unsigned W = 6
) (
    input logic         clk,
    input logic         rst_n,
    input logic         credit_in,
    input logic         credit_take,
    input logic [W-1:0] count,
    input logic         avail
);

  localparam logic [W-1:0] MAX = '1;

  // Two bits wider than the counter, so that a wrap would show
  logic [W+1:0] model_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q <= '0;
    end else begin
      model_q <= model_q + (W + 2)'(credit_in) - (W + 2)'(credit_take);
    end
  end

  // Only a held credit is spent, and the sender never gives more than the counter holds
  a_take_avail :
  assert property (@(posedge clk) disable iff (!rst_n) credit_take |-> avail);
  a_in_room :
  assert property (@(posedge clk) disable iff (!rst_n) credit_in && !credit_take |-> count != MAX);

  // No credit created or lost
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) {2'b00, count} == model_q);
  a_avail :
  assert property (@(posedge clk) disable iff (!rst_n) avail == (model_q != '0));

endmodule

bind wf_credit_cnt wf_credit_cnt_chk #(
    .W(W)
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .credit_in  (credit_in),
    .credit_take(credit_take),
    .count      (count),
    .avail      (avail)
);
