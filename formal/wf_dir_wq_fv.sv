// Formal harness for wf_dir_wq: the rows of one watched set drain in push order, and a lookup
// of the set sees the newest row pushed and not yet drained.
// Every bit of a row takes the same path through the queue, so we follow the low bits of each
// row, enough to tell every queued row apart. Rows are pushed whole and free, but following all
// 642 bits makes the induction step take minutes instead of seconds.
module wf_dir_wq_fv
  import wf_pkg::*;
#(
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        push_valid,
    input sf_set_t                     push_set,
    input logic    [SF_ROW_USED_W-1:0] push_code,
    input logic                        rd_valid,
    input logic    [   DIR_BANK_W-1:0] rd_bank,
    input sf_set_t                     look_set
);

  localparam int unsigned MARK_W = 4;

  typedef logic [SF_ROW_USED_W-1:0] code_t;
  typedef logic [MARK_W-1:0] mark_t;

  logic                      drain_valid;
  logic  [   DIR_BANK_W-1:0] drain_bank;
  logic  [SF_ROW_ADDR_W-1:0] drain_row;
  code_t                     drain_code;
  logic                      look_hit;
  code_t                     look_code;
  logic                      full;
  logic  [        CNT_W-1:0] count;

  wf_dir_wq #(
      .DEPTH(DEPTH)
  ) u_wq (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_valid (push_valid),
      .push_set   (push_set),
      .push_code  (push_code),
      .inject_ce  (1'b0),
      .inject_ue  (1'b0),
      .rd_valid   (rd_valid),
      .rd_bank    (rd_bank),
      .drain_valid(drain_valid),
      .drain_bank (drain_bank),
      .drain_row  (drain_row),
      .drain_code (drain_code),
      .look_set   (look_set),
      .look_hit   (look_hit),
      .look_code  (look_code),
      .full       (full),
      .count      (count)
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

  // The pipeline stalls D0 while the queue is full, so a push always finds a slot
  m_room :
  assume property (@(posedge clk) !push_valid || !full || drain_valid);

  // Total occupancy
  logic [CNT_W-1:0] total_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q <= '0;
    end else begin
      total_q <= total_q + CNT_W'(push_valid) - CNT_W'(drain_valid);
    end
  end

  a_count :
  assert property (@(posedge clk) count == total_q);
  a_count_max :
  assert property (@(posedge clk) total_q <= CNT_W'(DEPTH));
  a_full :
  assert property (@(posedge clk) full == (total_q == CNT_W'(DEPTH)));

  // The watched set, picked once by the solver, and a reference queue of its rows
  sf_set_t watch;

  always_ff @(posedge clk) begin
    watch <= watch;
  end

  mark_t [DEPTH-1:0] model_q;
  logic  [CNT_W-1:0] model_count_q;
  logic              model_push;
  logic              model_pop;
  logic  [CNT_W-1:0] model_tail;
  mark_t             model_newest;

  assign model_push = push_valid && (push_set == watch);
  assign model_pop  = drain_valid && ({drain_row, drain_bank} == watch);
  assign model_tail = model_count_q - CNT_W'(model_pop);

  always_comb begin
    model_newest = '0;
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (CNT_W'(slot + 1) == model_count_q) begin
        model_newest = model_q[slot];
      end
    end
  end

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
        model_q[slot] <= push_code[MARK_W-1:0];
      end else if (model_pop && (slot + 1 < DEPTH)) begin
        model_q[slot] <= model_q[(slot+1)%DEPTH];
      end
    end
  end

  // Rows of the set drain oldest first, and only queued rows drain
  a_drain_queued :
  assert property (@(posedge clk) !model_pop || (model_count_q != '0));
  a_drain_order :
  assert property (@(posedge clk) !model_pop || (drain_code[MARK_W-1:0] == model_q[0]));

  // A drain never uses the bank D0 reads
  a_drain_bank :
  assert property (@(posedge clk) !(drain_valid && rd_valid && (drain_bank == rd_bank)));

  // A lookup of the set hits exactly while a row of it is queued or pushed, and sees the
  // newest of those rows
  logic look_watch;
  logic push_now;

  assign look_watch = (look_set == watch);
  assign push_now   = push_valid && (push_set == watch);

  a_look_hit :
  assert property (@(posedge clk) !look_watch || (look_hit == (push_now || (model_count_q != '0))));
  a_look_push :
  assert property (@(posedge clk) !(look_watch && push_now) || (look_code[MARK_W-1:0] == push_code[MARK_W-1:0]));
  a_look_newest :
  assert property (@(posedge clk)
      !(look_watch && !push_now && (model_count_q != '0)) || (look_code[MARK_W-1:0] == model_newest));

  // The age matrix orders the occupied slots totally, and the watched set's slots, taken in
  // that order, hold the reference rows. These carry the induction.
  logic [DEPTH-1:0] watch_slot;
  logic             order_ok;
  logic             ranks_ok;
  logic [CNT_W-1:0] watch_count;

  always_comb begin
    order_ok    = 1'b1;
    ranks_ok    = 1'b1;
    watch_count = '0;
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      watch_slot[slot] = u_wq.occupied_q[slot] && (u_wq.set_q[slot] == watch);
      watch_count      = watch_count + CNT_W'(watch_slot[slot]);
    end
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      logic [CNT_W-1:0] rank;
      rank = '0;
      for (int unsigned other = 0; other < DEPTH; other++) begin
        if (other != slot) begin
          if (u_wq.occupied_q[slot] && u_wq.occupied_q[other] &&
              (u_wq.older_q[slot][other] == u_wq.older_q[other][slot])) begin
            order_ok = 1'b0;
          end
          for (int unsigned third = 0; third < DEPTH; third++) begin
            if ((third != slot) && (third != other) && u_wq.occupied_q[third] &&
                u_wq.older_q[slot][other] && u_wq.older_q[other][third] &&
                !u_wq.older_q[slot][third] && u_wq.occupied_q[slot] && u_wq.occupied_q[other]) begin
              order_ok = 1'b0;
            end
          end
          if (watch_slot[other] && u_wq.older_q[other][slot]) begin
            rank = rank + 1'b1;
          end
        end
      end
      for (int unsigned index = 0; index < DEPTH; index++) begin
        if (watch_slot[slot] && (rank == CNT_W'(index)) &&
            (u_wq.code_q[slot][MARK_W-1:0] != model_q[index])) begin
          ranks_ok = 1'b0;
        end
      end
    end
  end

  a_no_inject :
  assert property (@(posedge clk)
      ((u_wq.occupied_q & (u_wq.inject_ce_q | u_wq.inject_ue_q)) == '0) &&
      !u_wq.inject_ce_pending_q && !u_wq.inject_ue_pending_q);
  a_occupied :
  assert property (@(posedge clk) total_q == CNT_W'($countones(u_wq.occupied_q)));
  a_age_order :
  assert property (@(posedge clk) order_ok);
  a_watch_count :
  assert property (@(posedge clk) watch_count == model_count_q);
  a_watch_ranks :
  assert property (@(posedge clk) ranks_ok);

  // Reached: a lookup choosing among three queued rows of its set, and a drain passing a row
  // held back by a read of its bank
  c_newest_of_three :
  cover property (@(posedge clk) look_watch && !push_now && (model_count_q == CNT_W'(3)));
  c_drain_around :
  cover property (@(posedge clk)
      rd_valid && drain_valid && (model_count_q != '0) && (rd_bank == watch[DIR_BANK_W-1:0]));

endmodule
