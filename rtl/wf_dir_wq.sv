// Directory write queue: whole encoded rows from D3 waiting for their bank.
// Every cycle the oldest queued row whose bank D0 is not reading drains, so rows of one bank
// leave in order while other banks go around a busy one. D1 looks up the newest queued copy of
// its set, including the row D3 pushes in that same cycle. Error injection flips bits of one
// entry of the next row pushed, the one its push names, on its way into the RAM only, so queued
// copies stay clean.
module wf_dir_wq
  import wf_pkg::*;
#(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned ENTRY_W = SF_ENTRY_W,
    parameter  int unsigned WAYS    = SF_WAYS,
    localparam int unsigned CNT_W   = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                        push_valid,
    input sf_set_t                     push_set,
    input logic    [SF_ROW_USED_W-1:0] push_code,

    input logic    inject_ce,
    input logic    inject_ue,
    input sf_way_t inject_way,

    input logic                  rd_valid,
    input logic [DIR_BANK_W-1:0] rd_bank,

    output logic                     drain_valid,
    output logic [   DIR_BANK_W-1:0] drain_bank,
    output logic [SF_ROW_ADDR_W-1:0] drain_row,
    output logic [SF_ROW_USED_W-1:0] drain_code,

    input  sf_set_t                     look_set,
    output logic                        look_hit,
    output logic    [SF_ROW_USED_W-1:0] look_code,

    output logic             full,
    output logic [CNT_W-1:0] count
);

  logic    [        DEPTH-1:0]                    occupied_q;
  sf_set_t [        DEPTH-1:0]                    set_q;
  logic    [        DEPTH-1:0][SF_ROW_USED_W-1:0] code_q;
  logic    [        DEPTH-1:0]                    inject_ce_q;
  logic    [        DEPTH-1:0]                    inject_ue_q;
  sf_way_t [        DEPTH-1:0]                    inject_way_q;
  // older_q[i][j]: slot i was pushed before slot j
  logic    [        DEPTH-1:0][        DEPTH-1:0] older_q;
  logic    [        CNT_W-1:0]                    count_q;
  logic                                           inject_ce_pending_q;
  logic                                           inject_ue_pending_q;

  logic    [        DEPTH-1:0]                    drain_cand;
  logic    [        DEPTH-1:0]                    drain_sel;
  logic    [        DEPTH-1:0]                    slot_free;
  logic    [        DEPTH-1:0]                    alloc_sel;
  logic    [        DEPTH-1:0]                    look_match;
  logic    [        DEPTH-1:0]                    look_newest;
  logic                                           push_match;
  logic    [SF_ROW_USED_W-1:0]                    slot_code;
  logic    [SF_ROW_USED_W-1:0]                    drain_flip;
  logic    [SF_ROW_USED_W-1:0]                    drain_slot_code;
  logic                                           drain_inject_ce;
  logic                                           drain_inject_ue;
  sf_way_t                                        drain_inject_way;
  logic                                           push_inject_ce;
  logic                                           push_inject_ue;

  // Drain choice
  always_comb begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      drain_cand[slot] = occupied_q[slot]
          && !(rd_valid && (set_q[slot][DIR_BANK_W-1:0] == rd_bank));
    end
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      drain_sel[slot] = drain_cand[slot];
      for (int unsigned other = 0; other < DEPTH; other++) begin
        if (other != slot) begin
          drain_sel[slot] = drain_sel[slot] && !(drain_cand[other] && older_q[other][slot]);
        end
      end
    end
  end

  always_comb begin
    drain_bank       = '0;
    drain_row        = '0;
    drain_slot_code  = '0;
    drain_inject_ce  = 1'b0;
    drain_inject_ue  = 1'b0;
    drain_inject_way = '0;
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (drain_sel[slot]) begin
        drain_bank       = drain_bank | set_q[slot][DIR_BANK_W-1:0];
        drain_row        = drain_row | set_q[slot][SF_SET_W-1:DIR_BANK_W];
        drain_slot_code  = drain_slot_code | code_q[slot];
        drain_inject_ce  = drain_inject_ce | inject_ce_q[slot];
        drain_inject_ue  = drain_inject_ue | inject_ue_q[slot];
        drain_inject_way = drain_inject_way | inject_way_q[slot];
      end
    end
  end

  // Injected errors land in the low data bits of the named entry: one bit, or two for an
  // uncorrectable error
  always_comb begin
    drain_flip = '0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (drain_inject_way == sf_way_t'(way)) begin
        drain_flip[way*ENTRY_W]   = drain_inject_ce | drain_inject_ue;
        drain_flip[way*ENTRY_W+1] = drain_inject_ue;
      end
    end
  end

  assign drain_code  = drain_slot_code ^ drain_flip;
  assign drain_valid = (drain_sel != '0);

  // Slot for the push, a slot draining in this cycle can be reused
  assign slot_free   = ~occupied_q | drain_sel;
  always_comb begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      alloc_sel[slot] = slot_free[slot] && ((slot_free & ((DEPTH'(1) << slot) - 1'b1)) == '0);
    end
  end

  assign push_inject_ce = inject_ce_pending_q || inject_ce;
  assign push_inject_ue = inject_ue_pending_q || inject_ue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied_q          <= '0;
      older_q             <= '0;
      count_q             <= '0;
      inject_ce_pending_q <= 1'b0;
      inject_ue_pending_q <= 1'b0;
    end else begin
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        if (push_valid && alloc_sel[slot]) begin
          occupied_q[slot] <= 1'b1;
          for (int unsigned other = 0; other < DEPTH; other++) begin
            older_q[slot][other] <= 1'b0;
            if (other != slot) begin
              older_q[other][slot] <= occupied_q[other] && !drain_sel[other];
            end
          end
        end else if (drain_sel[slot]) begin
          occupied_q[slot] <= 1'b0;
        end
      end
      if (push_valid != drain_valid) begin
        count_q <= push_valid ? count_q + 1'b1 : count_q - 1'b1;
      end
      inject_ce_pending_q <= push_valid ? 1'b0 : push_inject_ce;
      inject_ue_pending_q <= push_valid ? 1'b0 : push_inject_ue;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (push_valid && alloc_sel[slot]) begin
        set_q[slot]        <= push_set;
        code_q[slot]       <= push_code;
        inject_ce_q[slot]  <= push_inject_ce;
        inject_ue_q[slot]  <= push_inject_ue;
        inject_way_q[slot] <= inject_way;
      end
    end
  end

  // Newest copy of a set
  assign push_match = push_valid && (push_set == look_set);
  always_comb begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      look_match[slot] = occupied_q[slot] && (set_q[slot] == look_set);
    end
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      look_newest[slot] = look_match[slot];
      for (int unsigned other = 0; other < DEPTH; other++) begin
        if (other != slot) begin
          look_newest[slot] = look_newest[slot] && !(look_match[other] && older_q[slot][other]);
        end
      end
    end
    slot_code = '0;
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (look_newest[slot]) begin
        slot_code = slot_code | code_q[slot];
      end
    end
  end

  assign look_hit = push_match || (look_match != '0);
  assign look_code = push_match ? push_code : slot_code;

  assign full = (count_q == CNT_W'(DEPTH));
  assign count = count_q;

endmodule
