// Assertions on every directory decision at its commit, in both variants
// The checker reads only the decision fields, and its disable iff samples the asynchronous reset
// on the clock
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module wf_dir_decide_chk
  import wf_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        dir_res_valid,
    input dir_result_t dir_res
);

  localparam int unsigned OWNER_W = $clog2(NUM_CACHE_AGENTS);

  // Reference decode of the result
  logic       cache_req;
  logic       io_opcode;
  agent_vec_t req_bit;
  agent_vec_t fwd_bit;
  logic       victim;
  logic       granted;
  logic       known;
  logic       checked;
  agent_vec_t kept;

  assign cache_req = (dir_res.req_agent < AGENT_W'(NUM_CACHE_AGENTS));
  assign io_opcode = (dir_res.opcode == REQ_IO_READ) || (dir_res.opcode == REQ_IO_WRITE) ||
      (dir_res.opcode == REQ_IO_WRITE_PARTIAL);
  assign req_bit = cache_req ? agent_vec_t'(1) << dir_res.req_agent[OWNER_W-1:0] : '0;
  assign fwd_bit = agent_vec_t'(1) << dir_res.fwd_tgt[OWNER_W-1:0];
  assign victim = (dir_res.opcode == REQ_VICTIM_CLEAN) || (dir_res.opcode == REQ_VICTIM_DIRTY);
  assign granted = (dir_res.grant_state != GS_I);
  assign known = !dir_res.holders_unknown;

  // Ingress answers a bad opcode, or a request from the wrong kind of agent, itself. The unit
  // bench of the pipeline sends such requests anyway, so they are left out here.
  assign checked = dir_res_valid && (dir_res.opcode <= REQ_IO_WRITE_PARTIAL) &&
      (io_opcode ? (dir_res.req_agent inside {5'd16, 5'd17}) : cache_req);

  // Holders after the transaction: the old holders less those invalidated, a FwdUnique owner
  // and a Victim's requester, who drops the line on its own
  assign kept = dir_res.prev_vec & ~dir_res.inv_vec & ~dir_res.invwb_vec &
      ~((dir_res.fwd && (dir_res.fwd_opcode == SNP_FWD_UNIQUE)) ? fwd_bit : '0) &
      ~(victim ? req_bit : '0);

  // The entry read is legal: I with no agent, S with some, E with exactly one
  a_prev_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked && known |->
      ((dir_res.prev_state == DIR_I) && (dir_res.prev_vec == '0)) ||
      ((dir_res.prev_state == DIR_S) && (dir_res.prev_vec != '0)) ||
      ((dir_res.prev_state == DIR_E) && $onehot(
      dir_res.prev_vec
  )));

  // The entry written is legal, so an owner never shares the line
  a_next_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked |->
      ((dir_res.next_state == DIR_I) && (dir_res.next_vec == '0)) ||
      ((dir_res.next_state == DIR_S) && (dir_res.next_vec != '0)) ||
      ((dir_res.next_state == DIR_E) && $onehot(
      dir_res.next_vec
  )));

  // It lists exactly the holders left and the requester it grants
  a_next_holders :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked |-> dir_res.next_vec == (kept | (granted ? req_bit : '0)));

  // Only a caching requester is granted, by a message, and every grant asks for a CompAck
  a_grant_cache :
  assert property (@(posedge clk) disable iff (!rst_n) checked && granted |-> cache_req);
  a_grant_compack :
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> dir_res.compack == granted);
  a_grant_message :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked && granted |->
      dir_res.data_rsp || dir_res.fwd || (dir_res.rsp && (dir_res.rsp_opcode == RSP_UPG_ACK)));

  // Forwards go to the recorded owner, never to the requester
  a_fwd_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked && dir_res.fwd |->
      known && (dir_res.prev_state == DIR_E) && ((dir_res.prev_vec & fwd_bit) != '0) &&
      (dir_res.fwd_tgt < AGENT_W'(NUM_CACHE_AGENTS)) && ((fwd_bit & req_bit) == '0));

  // InvAcks go to the requester, one per invalidated sharer
  a_inv_sharers :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked |-> ((dir_res.inv_vec & ~dir_res.prev_vec) == '0) &&
      ((dir_res.inv_vec & req_bit) == '0));
  a_inv_acks :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked |-> dir_res.ack_cnt == ack_cnt_t'($countones(
      dir_res.inv_vec
  )));

  // Unknown holders are all written back and invalidated
  a_unknown_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked && dir_res.holders_unknown |-> dir_res.invwb_vec == '1);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind wf_dir_pipe wf_dir_decide_chk u_dir_decide_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .dir_res_valid(dir_res_valid),
    .dir_res      (dir_res)
);

bind wf_dir_pipe_md wf_dir_decide_chk u_dir_decide_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .dir_res_valid(dir_res_valid),
    .dir_res      (dir_res)
);
