// Assertions for every wf_fifo, against a reference queue
// The payload is taken as a plain vector, because a bound type parameter would have to name
// the type in the scope of wf_fifo. The disable iff samples the asynchronous reset on the clock.
/* verilator lint_off SYNCASYNCNET */
module wf_fifo_chk #(
    parameter  int unsigned WIDTH = 1,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             in_ready,
    input logic             out_valid,
    input logic [WIDTH-1:0] out_data,
    input logic             out_ready,
    input logic [CNT_W-1:0] count
);

  // Reference queue, slot 0 holds the oldest item
  logic [WIDTH-1:0] model_q       [DEPTH];
  logic [CNT_W-1:0] model_count_q;
  logic             model_push;
  logic             model_pop;
  logic [CNT_W-1:0] model_tail;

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

  // Occupancy
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == model_count_q);
  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CNT_W'(DEPTH));
  a_in_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_ready == (model_count_q != CNT_W'(DEPTH)));
  a_out_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (model_count_q != '0));

  // Nothing lost, duplicated or reordered
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == model_q[0]);

endmodule

bind wf_fifo wf_fifo_chk #(
    .WIDTH($bits(T)),
    .DEPTH(DEPTH)
) u_chk (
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
