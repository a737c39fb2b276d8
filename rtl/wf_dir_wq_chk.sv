// Assertions for every wf_dir_wq, against a reference list of queued rows in push order
// The disable iff samples the asynchronous reset on the clock
/* verilator lint_off SYNCASYNCNET */
module wf_dir_wq_chk
  import wf_pkg::*;
#(
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        push_valid,
    input sf_set_t                     push_set,
    input logic    [SF_ROW_USED_W-1:0] push_code,
    input logic                        rd_valid,
    input logic    [   DIR_BANK_W-1:0] rd_bank,
    input logic                        drain_valid,
    input logic    [   DIR_BANK_W-1:0] drain_bank,
    input logic    [SF_ROW_ADDR_W-1:0] drain_row,
    input logic    [SF_ROW_USED_W-1:0] drain_code,
    input logic    [SF_ROW_USED_W-1:0] drain_flip,
    input sf_set_t                     look_set,
    input logic                        look_hit,
    input logic    [SF_ROW_USED_W-1:0] look_code,
    input logic    [        CNT_W-1:0] count
);

  typedef logic [SF_ROW_USED_W-1:0] code_t;

  // Reference rows, slot 0 the oldest
  sf_set_t             ref_set_q    [DEPTH];
  code_t               ref_code_q   [DEPTH];
  logic    [CNT_W-1:0] ref_count_q;
  sf_set_t             drain_set;
  logic                drain_found;
  logic    [CNT_W-1:0] drain_index;
  code_t               drain_oldest;
  logic                look_found;
  code_t               look_newest;

  assign drain_set = {drain_row, drain_bank};

  always_comb begin
    drain_found  = 1'b0;
    drain_index  = '0;
    drain_oldest = '0;
    look_found   = 1'b0;
    look_newest  = '0;
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if ((CNT_W'(slot) < ref_count_q) && (ref_set_q[slot] == drain_set) && !drain_found) begin
        drain_found  = 1'b1;
        drain_index  = CNT_W'(slot);
        drain_oldest = ref_code_q[slot];
      end
      if ((CNT_W'(slot) < ref_count_q) && (ref_set_q[slot] == look_set)) begin
        look_found  = 1'b1;
        look_newest = ref_code_q[slot];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_count_q <= '0;
    end else begin
      ref_count_q <= ref_count_q + CNT_W'(push_valid) - CNT_W'(drain_valid && drain_found);
    end
  end

  // A drained row leaves its place and the rows behind it move up
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      logic [CNT_W-1:0] source;
      logic [CNT_W-1:0] tail;
      source = CNT_W'(slot);
      tail   = ref_count_q;
      if (drain_valid && drain_found) begin
        tail = tail - 1'b1;
        if (CNT_W'(slot) >= drain_index) begin
          source = CNT_W'(slot + 1);
        end
      end
      if (push_valid && (CNT_W'(slot) == tail)) begin
        ref_set_q[slot]  <= push_set;
        ref_code_q[slot] <= push_code;
      end else if (source < CNT_W'(DEPTH)) begin
        ref_set_q[slot]  <= ref_set_q[PTR_W'(source)];
        ref_code_q[slot] <= ref_code_q[PTR_W'(source)];
      end
    end
  end

  // Occupancy
  a_wq_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == ref_count_q);

  // Rows of a set drain oldest first, never from the bank D0 reads
  a_wq_drain_queued :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid |-> drain_found);
  a_wq_drain_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_valid |-> (drain_code ^ drain_flip) == drain_oldest);
  a_wq_drain_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_valid && rd_valid |-> drain_bank != rd_bank);

  // A lookup hits exactly while a row of its set is queued or pushed, and sees the newest
  a_wq_look_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      look_hit == ((push_valid && (push_set == look_set)) || look_found));
  a_wq_look_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
      look_hit |-> look_code == ((push_valid && (push_set == look_set)) ? push_code : look_newest));

endmodule

bind wf_dir_wq wf_dir_wq_chk #(
    .DEPTH(DEPTH)
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .push_valid (push_valid),
    .push_set   (push_set),
    .push_code  (push_code),
    .rd_valid   (rd_valid),
    .rd_bank    (rd_bank),
    .drain_valid(drain_valid),
    .drain_bank (drain_bank),
    .drain_row  (drain_row),
    .drain_code (drain_code),
    .drain_flip (drain_flip),
    .look_set   (look_set),
    .look_hit   (look_hit),
    .look_code  (look_code),
    .count      (count)
);
