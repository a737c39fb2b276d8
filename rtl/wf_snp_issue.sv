// Snoop issue: forwards and invalidation expansion toward the egress.
// A forward from a D3 result is queued as a whole SNP and is at the output the next cycle.
// Invalidation vectors are queued per result, and the INV_WB vectors of evictions in a queue of
// their own. The two queues take turns, whole entries at a time, in expanding one target a cycle
// into a two-entry output queue. The output always takes a waiting forward before any
// expanded invalidation.
module wf_snp_issue
  import wf_pkg::*;
#(
    parameter int unsigned FWD_Q_DEPTH = 16,
    parameter int unsigned EXP_Q_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    input logic dir_res_valid,
    // Only the snoop fields of a result are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input dir_result_t dir_res,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic       evc_snp_valid,
    input evict_req_t evc_snp,

    output logic     snp_egr_valid,
    output snp_msg_t snp_egr,
    input  logic     egr_snp_ready,

    output logic fwd_sent,
    output logic inv_sent,
    output logic issue_stall
);

  localparam int unsigned EXP_W = 2 * NUM_CACHE_AGENTS;
  localparam int unsigned EXP_IDX_W = $clog2(EXP_W);
  localparam int unsigned OUT_Q_DEPTH = 2;

  typedef struct packed {
    trk_id_t    trk_id;
    line_addr_t line_addr;
    agent_id_t  req_agent;
    agent_txn_t req_txn;
    agent_vec_t invwb_vec;
    agent_vec_t inv_vec;
  } exp_entry_t;

  typedef logic [EXP_W-1:0] exp_vec_t;

  function automatic logic [EXP_IDX_W-1:0] exp_index(exp_vec_t onehot);
    logic [EXP_IDX_W-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < EXP_W; i++) begin
      if (onehot[i]) begin
        index = index | EXP_IDX_W'(i);
      end
    end
    return index;
  endfunction

  // Bound checker reads the queue levels
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                 fwd_in_ready;
  logic     [$clog2(FWD_Q_DEPTH+1)-1:0] fwd_count;
  logic                                 exp_in_ready;
  logic     [$clog2(EXP_Q_DEPTH+1)-1:0] exp_count;
  logic     [$clog2(OUT_Q_DEPTH+1)-1:0] out_count;
  logic                                 evc_in_ready;
  logic     [$clog2(EVICT_SLOTS+1)-1:0] evc_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Forward queue
  snp_msg_t                             fwd_in;
  logic                                 fwd_push;
  logic                                 fwd_valid;
  snp_msg_t                             fwd_head;
  logic                                 fwd_pop;

  always_comb begin
    fwd_in.tgt       = dir_res.fwd_tgt;
    fwd_in.opcode    = dir_res.fwd_opcode;
    fwd_in.line_addr = dir_res.line_addr;
    fwd_in.home_txn  = dir_res.trk_id;
    fwd_in.req_agent = dir_res.req_agent;
    fwd_in.req_txn   = dir_res.req_txn;
    fwd_in.state     = dir_res.grant_state;
    fwd_in.ack_cnt   = dir_res.ack_cnt;
  end

  assign fwd_push = dir_res_valid && dir_res.fwd;

  wf_fifo #(
      .T    (snp_msg_t),
      .DEPTH(FWD_Q_DEPTH)
  ) u_fwd_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fwd_push),
      .in_data  (fwd_in),
      .in_ready (fwd_in_ready),
      .out_valid(fwd_valid),
      .out_data (fwd_head),
      .out_ready(fwd_pop),
      .count    (fwd_count)
  );

  // Hold the directory pipeline while either queue could not take the results of the three
  // lookups already past D0, so a fabric withholding SNP credits never overflows a queue
  localparam int unsigned STALL_ROOM = 3;

  assign issue_stall = (fwd_count > ($bits(
      fwd_count
  ))'(FWD_Q_DEPTH - STALL_ROOM - 1)) || (exp_count > ($bits(
      exp_count
  ))'(EXP_Q_DEPTH - STALL_ROOM - 1));

  // Invalidation queue
  exp_entry_t exp_in;
  logic       exp_push;
  logic       exp_valid;
  exp_entry_t exp_head;
  logic       exp_pop;

  always_comb begin
    exp_in.trk_id    = dir_res.trk_id;
    exp_in.line_addr = dir_res.line_addr;
    exp_in.req_agent = dir_res.req_agent;
    exp_in.req_txn   = dir_res.req_txn;
    exp_in.invwb_vec = dir_res.invwb_vec;
    exp_in.inv_vec   = dir_res.inv_vec;
  end

  assign exp_push = dir_res_valid && ((dir_res.inv_vec | dir_res.invwb_vec) != '0);

  wf_fifo #(
      .T    (exp_entry_t),
      .DEPTH(EXP_Q_DEPTH)
  ) u_exp_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (exp_push),
      .in_data  (exp_in),
      .in_ready (exp_in_ready),
      .out_valid(exp_valid),
      .out_data (exp_head),
      .out_ready(exp_pop),
      .count    (exp_count)
  );

  // Eviction queue. An eviction leaves it only when all its snoops are out, and at most
  // EVICT_SLOTS are in flight, so it never overflows and needs no stall.
  exp_entry_t evc_in;
  logic       evc_push;
  logic       evc_valid;
  exp_entry_t evc_head;
  logic       evc_pop;

  // Only the line, entry and holders of an eviction are snooped
  /* verilator lint_off UNUSEDSIGNAL */
  dir_state_e evc_state;
  assign evc_state = evc_snp.state;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    evc_in.trk_id    = evc_snp.trk_id;
    evc_in.line_addr = evc_snp.line_addr;
    evc_in.req_agent = HOME_ID;
    evc_in.req_txn   = '0;
    evc_in.invwb_vec = evc_snp.vec;
    evc_in.inv_vec   = '0;
  end

  assign evc_push = evc_snp_valid && (evc_snp.vec != '0);

  wf_fifo #(
      .T    (exp_entry_t),
      .DEPTH(EVICT_SLOTS)
  ) u_evc_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (evc_push),
      .in_data  (evc_in),
      .in_ready (evc_in_ready),
      .out_valid(evc_valid),
      .out_data (evc_head),
      .out_ready(evc_pop),
      .count    (evc_count)
  );

  // Source of the entry being expanded, held until its last target
  logic                       src_evc_q;
  logic                       turn_evc_q;
  logic                       mid_entry;
  logic                       use_evc;
  logic                       cur_valid;
  exp_entry_t                 cur_head;

  // Expansion, lowest remaining target first, Inv before InvWb
  exp_vec_t                   exp_sent_q;
  exp_vec_t                   exp_rem;
  exp_vec_t                   exp_pick;
  logic       [EXP_IDX_W-1:0] exp_idx;
  logic                       exp_last;
  logic                       exp_step;
  logic                       out_in_ready;
  snp_msg_t                   exp_snp;

  assign mid_entry = (exp_sent_q != '0);
  assign use_evc   = mid_entry ? src_evc_q : (evc_valid && (!exp_valid || turn_evc_q));
  assign cur_valid = use_evc ? evc_valid : exp_valid;
  assign cur_head  = use_evc ? evc_head : exp_head;

  assign exp_rem   = {cur_head.invwb_vec, cur_head.inv_vec} & ~exp_sent_q;
  assign exp_pick  = exp_rem & (~exp_rem + 1'b1);
  assign exp_idx   = exp_index(exp_pick);
  assign exp_last  = ((exp_rem & ~exp_pick) == '0);
  assign exp_step  = cur_valid && out_in_ready;
  assign exp_pop   = exp_step && exp_last && !use_evc;
  assign evc_pop   = exp_step && exp_last && use_evc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_evc_q  <= 1'b0;
      turn_evc_q <= 1'b0;
    end else if (exp_step) begin
      src_evc_q <= use_evc;
      if (exp_last) begin
        turn_evc_q <= !use_evc;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_sent_q <= '0;
    end else if (exp_step) begin
      exp_sent_q <= exp_last ? '0 : (exp_sent_q | exp_pick);
    end
  end

  always_comb begin
    exp_snp.tgt       = AGENT_W'(exp_idx[EXP_IDX_W-2:0]);
    exp_snp.opcode    = exp_idx[EXP_IDX_W-1] ? SNP_INV_WB : SNP_INV;
    exp_snp.line_addr = cur_head.line_addr;
    exp_snp.home_txn  = cur_head.trk_id;
    exp_snp.req_agent = cur_head.req_agent;
    exp_snp.req_txn   = cur_head.req_txn;
    exp_snp.state     = GS_I;
    exp_snp.ack_cnt   = '0;
  end

  logic     out_valid;
  snp_msg_t out_head;
  logic     out_pop;

  wf_fifo #(
      .T    (snp_msg_t),
      .DEPTH(OUT_Q_DEPTH)
  ) u_out_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (exp_step),
      .in_data  (exp_snp),
      .in_ready (out_in_ready),
      .out_valid(out_valid),
      .out_data (out_head),
      .out_ready(out_pop),
      .count    (out_count)
  );

  // Output, forwards first
  assign snp_egr_valid = fwd_valid || out_valid;
  assign snp_egr       = fwd_valid ? fwd_head : out_head;
  assign fwd_pop       = fwd_valid && egr_snp_ready;
  assign out_pop       = !fwd_valid && out_valid && egr_snp_ready;

  assign fwd_sent      = fwd_pop;
  assign inv_sent      = out_pop;

endmodule
