// Eviction engine (SF): back-invalidates the line whose way a miss took at D3.
// Each of the 16 slots holds one eviction and the held tracker entry that lends it a data
// buffer slot. At creation the line gets a placeholder in the memory interface and the
// tracker drops speculative data of the line, and the snoop engine sends INV_WB to every
// holder. Dirty answers are written back, clean ones cancel the placeholder, and the slot
// reports completion to the directory pipeline before it frees its tracker entry.
module wf_evict
  import wf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Creation at D3, and a lookup parking on an eviction at D3
    input logic       dir_evc_valid,
    input evict_req_t dir_evc,
    input logic       dir_evc_park_valid,
    input line_addr_t dir_evc_park_line,

    // Directory pipeline: D1 line compare, free slots, completions
    input  line_addr_t                 dir_evc_look_line,
    output logic                       evc_dir_look_hit,
    output logic       [EVC_CNT_W-1:0] evc_dir_free,
    output logic                       evc_dir_done_valid,
    output sf_set_t                    evc_dir_done_set,

    // Snoop engine
    output logic       evc_snp_valid,
    output evict_req_t evc_snp,
    input  logic       snp_evc_done_valid,
    input  snp_done_t  snp_evc_done,

    // Tracker
    output logic       evc_trk_kill_valid,
    output line_addr_t evc_trk_kill_line,
    output logic       evc_trk_rel_valid,
    output trk_id_t    evc_trk_rel_id,

    // Memory interface
    output logic        evc_mem_hold_valid,
    output line_addr_t  evc_mem_hold_line,
    output logic        evc_mem_cancel_valid,
    output line_addr_t  evc_mem_cancel_line,
    output logic        evc_mem_wr_valid,
    output mem_wr_req_t evc_mem_wr,
    input  logic        mem_evc_wr_ready,
    input  logic        mem_evc_wr_free_valid,
    input  trk_id_t     mem_evc_wr_free_id,

    output perf_vec_t evc_perf
);

  localparam int unsigned SLOT_W = $clog2(EVICT_SLOTS);

  typedef logic [EVICT_SLOTS-1:0] slot_vec_t;
  typedef logic [SLOT_W-1:0] slot_t;

  typedef enum logic [2:0] {
    EVC_FREE   = 3'd0,
    EVC_SNOOP  = 3'd1,
    EVC_FINISH = 3'd2,
    EVC_WRITE  = 3'd3,
    EVC_DONE   = 3'd4,
    EVC_LINGER = 3'd5
  } slot_state_e;

  function automatic slot_t slot_index(slot_vec_t onehot);
    slot_t index;
    index = '0;
    for (int unsigned slot = 0; slot < EVICT_SLOTS; slot++) begin
      if (onehot[slot]) begin
        index = index | slot_t'(slot);
      end
    end
    return index;
  endfunction

  slot_state_e [EVICT_SLOTS-1:0] state_q;
  logic        [EVICT_SLOTS-1:0] dirty_q;
  logic        [EVICT_SLOTS-1:0] mem_owns_q;
  trk_id_t     [EVICT_SLOTS-1:0] trk_id_q;
  line_addr_t  [EVICT_SLOTS-1:0] line_q;
  sf_set_t     [EVICT_SLOTS-1:0] set_q;
  logic        [  EVC_CNT_W-1:0] free_cnt_q;
  logic                          wr_valid_q;
  slot_t                         wr_slot_q;

  slot_vec_t                     is_free;
  slot_vec_t                     active;
  slot_vec_t                     look_match;
  slot_vec_t                     snoop_done_hit;
  slot_vec_t                     mem_free_hit;
  slot_vec_t                     clean_req;
  slot_vec_t                     dirty_req;
  slot_vec_t                     done_req;
  slot_vec_t                     rel_req;
  slot_vec_t                     clean_grant;
  slot_vec_t                     dirty_grant;
  slot_vec_t                     done_grant;
  slot_vec_t                     rel_grant;
  logic                          clean_any;
  logic                          dirty_any;
  logic                          done_any;
  logic                          rel_any;
  slot_t                         clean_slot;
  slot_t                         dirty_slot;
  slot_t                         done_slot;
  slot_t                         rel_slot;
  slot_t                         new_slot;
  logic                          create;
  logic                          no_holders;
  logic                          wr_fire;
  logic                          wr_load;

  // Slot decode
  always_comb begin
    for (int unsigned slot = 0; slot < EVICT_SLOTS; slot++) begin
      is_free[slot] = (state_q[slot] == EVC_FREE);
      active[slot] = (state_q[slot] == EVC_SNOOP) || (state_q[slot] == EVC_FINISH) ||
          (state_q[slot] == EVC_WRITE) || (state_q[slot] == EVC_DONE);
      look_match[slot] = active[slot] && (line_q[slot] == dir_evc_look_line);
      snoop_done_hit[slot] = snp_evc_done_valid && (state_q[slot] == EVC_SNOOP) &&
          (trk_id_q[slot] == snp_evc_done.trk_id);
      mem_free_hit[slot] = mem_evc_wr_free_valid && mem_owns_q[slot] &&
          (trk_id_q[slot] == mem_evc_wr_free_id);
      clean_req[slot] = (state_q[slot] == EVC_FINISH) && !dirty_q[slot];
      dirty_req[slot] = (state_q[slot] == EVC_FINISH) && dirty_q[slot];
      done_req[slot] = (state_q[slot] == EVC_DONE);
      rel_req[slot] = (state_q[slot] == EVC_LINGER) && !mem_owns_q[slot];
    end
  end

  // The eviction D3 creates in this cycle is compared too, so the table covers every
  // eviction that passed D3 before the lookup's D2
  assign evc_dir_look_hit = (look_match != '0) ||
      (dir_evc_valid && (dir_evc.line_addr == dir_evc_look_line));

  // Creation
  assign create = dir_evc_valid;
  assign new_slot = slot_index(is_free & ~(is_free - 1'b1));
  assign no_holders = (dir_evc.vec == '0);

  assign evc_snp_valid = create && !no_holders;
  assign evc_snp = dir_evc;

  assign evc_mem_hold_valid = create;
  assign evc_mem_hold_line = dir_evc.line_addr;

  // A parking lookup uses the same search port to drop its speculative read. D3 holds one
  // lookup, so it either creates an eviction or parks on one.
  assign evc_trk_kill_valid = create || dir_evc_park_valid;
  assign evc_trk_kill_line = create ? dir_evc.line_addr : dir_evc_park_line;

  // Clean finishes cancel their placeholder, one a cycle
  wf_rr_arb #(
      .N(EVICT_SLOTS)
  ) u_clean_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (clean_req),
      .grant      (clean_grant),
      .grant_valid(clean_any),
      .advance    (clean_any)
  );

  assign clean_slot           = slot_index(clean_grant);
  assign evc_mem_cancel_valid = clean_any;
  assign evc_mem_cancel_line  = line_q[clean_slot];

  // Dirty finishes write their slot back, one offered at a time
  wf_rr_arb #(
      .N(EVICT_SLOTS)
  ) u_dirty_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (dirty_req),
      .grant      (dirty_grant),
      .grant_valid(dirty_any),
      .advance    (wr_load)
  );

  assign dirty_slot = slot_index(dirty_grant);
  assign wr_fire    = wr_valid_q && mem_evc_wr_ready;
  assign wr_load    = dirty_any && (!wr_valid_q || wr_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
      wr_slot_q  <= '0;
    end else if (wr_load || wr_fire) begin
      wr_valid_q <= wr_load;
      wr_slot_q  <= wr_load ? dirty_slot : wr_slot_q;
    end
  end

  assign evc_mem_wr_valid = wr_valid_q;
  assign evc_mem_wr = '{
          trk_id: trk_id_q[wr_slot_q],
          line_addr: line_q[wr_slot_q],
          be: '1,
          meta_valid: 1'b0,
          meta_only: 1'b0,
          meta: '0
      };

  // Completions reach the directory pipeline one a cycle. A slot keeps its line in the compare
  // until the cycle its completion is reported, so a lookup that matched it is always woken.
  wf_rr_arb #(
      .N(EVICT_SLOTS)
  ) u_done_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (done_req),
      .grant      (done_grant),
      .grant_valid(done_any),
      .advance    (done_any)
  );

  assign done_slot          = slot_index(done_grant);
  assign evc_dir_done_valid = done_any;
  assign evc_dir_done_set   = set_q[done_slot];

  // Tracker entries go back once the memory interface has read the slot for W or merged it
  wf_rr_arb #(
      .N(EVICT_SLOTS)
  ) u_rel_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (rel_req),
      .grant      (rel_grant),
      .grant_valid(rel_any),
      .advance    (rel_any)
  );

  assign rel_slot          = slot_index(rel_grant);
  assign evc_trk_rel_valid = rel_any;
  assign evc_trk_rel_id    = trk_id_q[rel_slot];

  // Slot state
  for (genvar slot = 0; slot < EVICT_SLOTS; slot++) begin : g_slot
    logic create_here;
    logic wr_fire_here;

    assign create_here  = create && (new_slot == slot_t'(slot));
    assign wr_fire_here = wr_fire && (wr_slot_q == slot_t'(slot));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[slot]    <= EVC_FREE;
        dirty_q[slot]    <= 1'b0;
        mem_owns_q[slot] <= 1'b0;
      end else begin
        if (create_here) begin
          state_q[slot] <= no_holders ? EVC_FINISH : EVC_SNOOP;
        end else if (snoop_done_hit[slot]) begin
          state_q[slot] <= EVC_FINISH;
        end else if (clean_any && clean_grant[slot]) begin
          state_q[slot] <= EVC_DONE;
        end else if (wr_load && dirty_grant[slot]) begin
          state_q[slot] <= EVC_WRITE;
        end else if (wr_fire_here) begin
          state_q[slot] <= EVC_DONE;
        end else if (done_any && done_grant[slot]) begin
          state_q[slot] <= EVC_LINGER;
        end else if (rel_any && rel_grant[slot]) begin
          state_q[slot] <= EVC_FREE;
        end

        if (create_here) begin
          dirty_q[slot] <= 1'b0;
        end else if (snoop_done_hit[slot]) begin
          dirty_q[slot] <= snp_evc_done.dirty;
        end

        if (wr_fire_here) begin
          mem_owns_q[slot] <= 1'b1;
        end else if (mem_free_hit[slot]) begin
          mem_owns_q[slot] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (create_here) begin
        trk_id_q[slot] <= dir_evc.trk_id;
        line_q[slot]   <= dir_evc.line_addr;
        set_q[slot]    <= sf_set_of(dir_evc.line_addr);
      end
    end
  end

  // Free slots, as the directory pipeline reserves them at D2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_cnt_q <= EVC_CNT_W'(EVICT_SLOTS);
    end else if (create != rel_any) begin
      free_cnt_q <= create ? free_cnt_q - 1'b1 : free_cnt_q + 1'b1;
    end
  end

  assign evc_dir_free = free_cnt_q;

  always_comb begin
    evc_perf             = '0;
    evc_perf[PERF_EVICT] = create;
  end

  // The holders alone decide the snoops, so the entry's state is not read here
  /* verilator lint_off UNUSEDSIGNAL */
  dir_state_e unused_state;
  assign unused_state = dir_evc.state;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
