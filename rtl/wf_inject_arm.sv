// Armed error injection, taken by the next eligible write
module wf_inject_arm (
    input  logic clk,
    input  logic rst_n,
    input  logic inject,
    input  logic eligible,
    output logic take
);

  logic armed_q;
  logic pending;

  // A pulse in the cycle of an eligible write is taken at once, and a second pulse while armed
  // still leaves one error
  assign pending = armed_q || inject;
  assign take = pending && eligible;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= pending && !eligible;
    end
  end

endmodule
