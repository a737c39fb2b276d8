// Per-agent counters of one request pool
module wf_ing_agent_cnt #(
    parameter  int unsigned LANES  = 16,
    parameter  int unsigned CNT_W  = 9,
    localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              inc_valid,
    input  logic [LANE_W-1:0] inc_lane,
    input  logic              dec_valid,
    input  logic [LANE_W-1:0] dec_lane,
    output logic [ LANES-1:0] nonzero
);

  logic [CNT_W-1:0] count_q[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic inc;
    logic dec;

    assign inc = inc_valid && (inc_lane == LANE_W'(lane));
    assign dec = dec_valid && (dec_lane == LANE_W'(lane));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[lane] <= '0;
      end else if (inc != dec) begin
        count_q[lane] <= inc ? count_q[lane] + 1'b1 : count_q[lane] - 1'b1;
      end
    end

    assign nonzero[lane] = (count_q[lane] != '0);
  end

endmodule
