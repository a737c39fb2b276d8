// Tracker scheduler: one pending entry per cycle into a registered valid/ready output.
// Entries are picked round robin. An optional bypass loads a request that is not yet in the
// entry array (a new allocation) straight into the output register, and when both compete the
// bypass and the array take turns, so neither side can starve the other.
module wf_trk_sched #(
    parameter type T = logic,
    parameter int unsigned N = 128,
    localparam int unsigned ID_W = $clog2(N)
) (
    input logic clk,
    input logic rst_n,

    input  logic [   N-1:0] cand,
    input  T                cand_data[N],
    input  logic            byp_valid,
    input  T                byp_data,
    input  logic [ID_W-1:0] byp_id,
    output logic [   N-1:0] take,
    output logic            byp_take,

    output logic            out_valid,
    output T                out_data,
    output logic [ID_W-1:0] out_id,
    input  logic            out_ready
);

  logic [N-1:0] grant;
  logic grant_valid;
  logic [ID_W-1:0] grant_id;
  logic load;
  logic byp_sel;
  logic array_turn_q;
  logic out_valid_q;
  T out_data_q;
  T pick_data;
  logic [ID_W-1:0] out_id_q;

  assign load = !out_valid_q || out_ready;
  assign byp_sel = byp_valid && (!grant_valid || !array_turn_q);
  assign byp_take = load && byp_sel;
  assign take = (load && !byp_sel) ? grant : '0;

  wf_trk_pick #(
      .N(N)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (cand),
      .advance    (load && !byp_sel),
      .grant      (grant),
      .grant_valid(grant_valid),
      .grant_id   (grant_id)
  );

  // Payload of the picked entry
  always_comb begin
    pick_data = '0;
    for (int i = 0; i < N; i++) begin
      pick_data = T'(pick_data | (grant[i] ? cand_data[i] : T'('0)));
    end
  end

  // Turn flips on every conflict
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      array_turn_q <= 1'b0;
    end else if (load && byp_valid && grant_valid) begin
      array_turn_q <= byp_sel;
    end
  end

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_data_q  <= T'('0);
      out_id_q    <= '0;
    end else if (load) begin
      out_valid_q <= byp_sel || grant_valid;
      out_data_q  <= byp_sel ? byp_data : pick_data;
      out_id_q    <= byp_sel ? byp_id : grant_id;
    end
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;
  assign out_id    = out_id_q;

endmodule
