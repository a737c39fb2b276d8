// Credit return toward the fabric, one pulse per cycle
module wf_ing_crd_ret #(
    parameter  int unsigned DEPTH = 8,
    parameter  int unsigned FREES = 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             enable,
    input  logic [FREES-1:0] entry_free,
    output logic             credit,
    output logic [CNT_W-1:0] owed
);

  logic [CNT_W-1:0] owed_q;
  logic             credit_q;
  logic             credit_d;
  logic [CNT_W-1:0] freed;

  always_comb begin
    freed = '0;
    for (int unsigned i = 0; i < FREES; i++) begin
      freed = freed + CNT_W'(entry_free[i]);
    end
  end

  // The queue starts empty, so every entry is owed to the fabric after reset
  assign credit_d = enable && (owed_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= CNT_W'(DEPTH);
    end else if ((freed != '0) || credit_d) begin
      owed_q <= owed_q + freed - CNT_W'(credit_d);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= 1'b0;
    end else begin
      credit_q <= credit_d;
    end
  end

  assign credit = credit_q;
  assign owed   = owed_q;

endmodule
