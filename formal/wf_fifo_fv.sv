// Formal harness for wf_fifo against a shift-register model of an ideal queue
module wf_fifo_fv #(
    parameter  int unsigned DEPTH = 3,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input logic [3:0] in_data,
    input logic       out_ready
);

  typedef logic [3:0] data_t;

  logic              in_ready;
  logic              out_valid;
  data_t             out_data;
  logic  [CNT_W-1:0] count;

  wf_fifo #(
      .T    (data_t),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_data),
      .in_ready (in_ready),
      .out_valid(out_valid),
      .out_data (out_data),
      .out_ready(out_ready),
      .count    (count)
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

  // Reference queue, slot 0 holds the oldest item
  data_t [DEPTH-1:0] model_q;
  logic  [CNT_W-1:0] model_count_q;
  logic              model_push;
  logic              model_pop;
  logic  [CNT_W-1:0] model_tail;

  assign model_push = in_valid && (model_count_q != CNT_W'(DEPTH));
  assign model_pop  = out_ready && (model_count_q != '0);
  assign model_tail = model_count_q - CNT_W'(model_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count_q <= '0;
    end else begin
      model_count_q <= model_count_q + CNT_W'(model_push) - CNT_W'(model_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (model_push && (model_tail == CNT_W'(slot))) begin
        model_q[slot] <= in_data;
      end else if (model_pop && (slot + 1 < DEPTH)) begin
        model_q[slot] <= model_q[(slot+1)%DEPTH];
      end
    end
  end

  // Occupancy matches and never passes the depth
  a_count :
  assert property (@(posedge clk) count == model_count_q);
  a_count_max :
  assert property (@(posedge clk) count <= CNT_W'(DEPTH));
  a_in_ready :
  assert property (@(posedge clk) in_ready == (model_count_q != CNT_W'(DEPTH)));
  a_out_valid :
  assert property (@(posedge clk) out_valid == (model_count_q != '0));

  // Nothing lost, duplicated or reordered
  a_order :
  assert property (@(posedge clk) !out_valid || (out_data == model_q[0]));

  // Reached: a full queue popped and pushed again, with the pointers wrapped
  c_full_refill :
  cover property (@(posedge clk)
      rst_n && (count == CNT_W'(DEPTH)) && (u_fifo.wr_ptr_q != '0) && out_ready);

endmodule
