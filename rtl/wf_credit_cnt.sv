// Credit counter, starts empty
module wf_credit_cnt #(
    parameter int unsigned W = 6
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         credit_in,
    input  logic         credit_take,
    output logic [W-1:0] count,
    output logic         avail
);

  logic [W-1:0] count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (credit_in != credit_take) begin
      count_q <= credit_in ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  assign count = count_q;
  assign avail = (count_q != '0);

endmodule
