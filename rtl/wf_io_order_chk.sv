// I/O ordering assertions: links, commits and completions in sequence, deferred links held, reset
module wf_io_order_chk
  import wf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic trk_io_arrive_valid,
    input io_arrive_t trk_io_arrive,
    input logic io_trk_link_now,
    input logic io_trk_ordered,
    input logic io_trk_link_valid,
    input trk_id_t io_trk_link_id,
    input logic trk_io_link_ready,
    input trk_vec_t io_trk_lookup,
    input logic dir_io_commit_valid,
    input trk_id_t dir_io_commit_id,
    input trk_vec_t io_trk_turn,
    input logic [IO_MAX_OUTSTANDING-1:0] place_valid[NUM_IO_AGENTS],
    input trk_id_t place_trk[NUM_IO_AGENTS][IO_MAX_OUTSTANDING],
    input io_seq_t link_next[NUM_IO_AGENTS],
    input io_seq_t commit_next[NUM_IO_AGENTS],
    input io_seq_t done_next[NUM_IO_AGENTS],
    input logic trk_io_wr_valid,
    input trk_id_t trk_io_wr_id,
    input logic io_mem_wr_hold,
    input logic io_buf_poison_valid,
    input trk_id_t io_buf_poison_slot
);

  localparam int unsigned PLACE_W = $clog2(IO_MAX_OUTSTANDING);

  io_seq_t outstanding[NUM_IO_AGENTS];
  io_seq_t committed[NUM_IO_AGENTS];
  logic counts_bad;
  logic commit_bad;

  // Links, commits and completions follow one another, and a commit that names a place must be
  // the agent's next
  always_comb begin
    counts_bad = 1'b0;
    commit_bad = 1'b0;
    for (int a = 0; a < NUM_IO_AGENTS; a++) begin
      outstanding[a] = link_next[a] - done_next[a];
      committed[a]   = commit_next[a] - done_next[a];
      counts_bad     = counts_bad || (committed[a] > outstanding[a]);
      for (int p = 0; p < IO_MAX_OUTSTANDING; p++) begin
        if (dir_io_commit_valid && place_valid[a][p] && (place_trk[a][p] == dir_io_commit_id)
            && ((PLACE_W'(p) != commit_next[a][PLACE_W-1:0])
            || (committed[a] >= io_seq_t'(IO_MAX_OUTSTANDING)))) begin
          commit_bad = 1'b1;
        end
      end
    end
  end

  // Quiet in reset
  // The reset check samples rst_n on the clock on purpose
  // verilator lint_off SYNCASYNCNET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !io_trk_link_valid && io_trk_turn == '0);
  // verilator lint_on SYNCASYNCNET

  // An agent never has more than eight writes linked and not completed
  a_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding[0] <= io_seq_t'(IO_MAX_OUTSTANDING) &&
      outstanding[1] <= io_seq_t'(IO_MAX_OUTSTANDING));

  // An agent's writes commit in io_seq order and never ahead of their links
  a_commit_counts :
  assert property (@(posedge clk) disable iff (!rst_n) !counts_bad);

  a_commit_order :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_bad);

  // At most one lookup and one turn per agent
  a_lookups :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(io_trk_lookup) <= NUM_IO_AGENTS);

  a_turns :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(io_trk_turn) <= NUM_IO_AGENTS);

  // A write that is not ordered links at once
  a_unordered_links :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_io_arrive_valid && !io_trk_ordered |-> io_trk_link_now);

  // A deferred link stays offered until taken
  a_link_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      io_trk_link_valid && !trk_io_link_ready |=> io_trk_link_valid && $stable(
      io_trk_link_id
  ));

  // Poison from a byte-enable check goes to the slot of the write offered in that cycle
  a_poison_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      io_buf_poison_valid |-> trk_io_wr_valid && !io_mem_wr_hold
      && (io_buf_poison_slot == trk_io_wr_id));

  logic unused_chk;
  assign unused_chk = ^trk_io_arrive;

endmodule

bind wf_io_order wf_io_order_chk u_wf_io_order_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .trk_io_arrive_valid(trk_io_arrive_valid),
    .trk_io_arrive      (trk_io_arrive),
    .io_trk_link_now    (io_trk_link_now),
    .io_trk_ordered     (io_trk_ordered),
    .io_trk_link_valid  (io_trk_link_valid),
    .io_trk_link_id     (io_trk_link_id),
    .trk_io_link_ready  (trk_io_link_ready),
    .io_trk_lookup      (io_trk_lookup),
    .dir_io_commit_valid(dir_io_commit_valid),
    .dir_io_commit_id   (dir_io_commit_id),
    .io_trk_turn        (io_trk_turn),
    .place_valid        (place_valid_q),
    .place_trk          (place_trk_q),
    .link_next          (link_next_q),
    .commit_next        (commit_next_q),
    .done_next          (done_next_q),
    .trk_io_wr_valid    (trk_io_wr_valid),
    .trk_io_wr_id       (trk_io_wr_id),
    .io_mem_wr_hold     (io_mem_wr_hold),
    .io_buf_poison_valid(io_buf_poison_valid),
    .io_buf_poison_slot (io_buf_poison_slot)
);
