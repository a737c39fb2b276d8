// Formal harness for wf_dir_decide: every legal directory entry and request is decided into a
// legal entry that lists exactly the agents left holding the line
module wf_dir_decide_fv
  import wf_pkg::*;
(
    input req_opcode_e req_opcode,
    input agent_id_t   req_agent,
    input dir_state_e  prev_state,
    input agent_vec_t  prev_vec,
    input logic        holders_unknown
);

  logic         take_way;
  logic         proto_err;
  dir_state_e   next_state;
  agent_vec_t   next_vec;
  logic         mem_data;
  grant_state_e grant_state;
  ack_cnt_t     ack_cnt;
  logic         fwd;
  snp_opcode_e  fwd_opcode;
  agent_id_t    fwd_tgt;
  agent_vec_t   inv_vec;
  agent_vec_t   invwb_vec;
  logic         rsp;
  rsp_opcode_e  rsp_opcode;
  logic         data_rsp;
  logic         pull;
  logic         compack;
  logic         mem_write;
  logic         unknown;

  wf_dir_decide u_decide (
      .req_opcode     (req_opcode),
      .req_agent      (req_agent),
      .prev_state     (prev_state),
      .prev_vec       (prev_vec),
      .holders_unknown(holders_unknown),
      .take_way       (take_way),
      .proto_err      (proto_err),
      .next_state     (next_state),
      .next_vec       (next_vec),
      .mem_data       (mem_data),
      .grant_state    (grant_state),
      .ack_cnt        (ack_cnt),
      .fwd            (fwd),
      .fwd_opcode     (fwd_opcode),
      .fwd_tgt        (fwd_tgt),
      .inv_vec        (inv_vec),
      .invwb_vec      (invwb_vec),
      .rsp            (rsp),
      .rsp_opcode     (rsp_opcode),
      .data_rsp       (data_rsp),
      .pull           (pull),
      .compack        (compack),
      .mem_write      (mem_write),
      .unknown        (unknown)
  );

  // Reference decode of the request and the entry
  logic        cache_req;
  agent_vec_t  req_bit;
  agent_vec_t  fwd_bit;
  logic        victim;
  logic        granted;
  agent_vec_t  kept;
  int unsigned inv_count;

  assign cache_req = (req_agent < AGENT_W'(NUM_CACHE_AGENTS));
  assign req_bit = cache_req ? agent_vec_t'(1) << req_agent[3:0] : '0;
  assign fwd_bit = agent_vec_t'(1) << fwd_tgt[3:0];
  assign victim = (req_opcode == REQ_VICTIM_CLEAN) || (req_opcode == REQ_VICTIM_DIRTY);
  assign granted = (grant_state != GS_I);

  // Holders after the transaction: the old holders less those invalidated, a FwdUnique owner
  // and a Victim's requester, who drops the line on its own
  assign kept = prev_vec & ~inv_vec & ~invwb_vec &
      ~((fwd && (fwd_opcode == SNP_FWD_UNIQUE)) ? fwd_bit : '0) & ~(victim ? req_bit : '0);

  always_comb begin
    inv_count = 0;
    for (int unsigned agent = 0; agent < NUM_CACHE_AGENTS; agent++) begin
      inv_count += int'(inv_vec[agent]);
    end
  end

  // Ingress answers a bad opcode or a request from the wrong kind of agent itself, so only
  // caching agents reach here with coherent requests and only I/O agents with I/O ones
  logic io_opcode;

  assign io_opcode = (req_opcode == REQ_IO_READ) || (req_opcode == REQ_IO_WRITE) ||
      (req_opcode == REQ_IO_WRITE_PARTIAL);

  always_comb begin
    m_opcode : assume (req_opcode <= REQ_IO_WRITE_PARTIAL);
    m_source : assume (io_opcode ? ((req_agent == 5'd16) || (req_agent == 5'd17)) : cache_req);
  end

  // The directory holds only legal entries: I with no agent, S with some, E with exactly one
  always_comb begin
    m_state_code : assume (prev_state != dir_state_e'(2'd3));
    m_entry_i : assume ((prev_state != DIR_I) || (prev_vec == '0));
    m_entry_s : assume ((prev_state != DIR_S) || (prev_vec != '0));
    m_entry_e :
    assume ((prev_state != DIR_E) || ((prev_vec != '0) && ((prev_vec & (prev_vec - 1'b1)) == '0)));
  end

  always_comb begin
    // The next entry is legal, so an owner never shares the line
    a_next_code : assert (next_state != dir_state_e'(2'd3));
    a_next_i : assert ((next_state != DIR_I) || (next_vec == '0));
    a_next_s : assert ((next_state != DIR_S) || (next_vec != '0));
    a_next_e :
    assert ((next_state != DIR_E) || ((next_vec != '0) && ((next_vec & (next_vec - 1'b1)) == '0)));

    // The entry lists exactly the holders left and the requester it grants
    a_next_holders : assert (next_vec == (kept | (granted ? req_bit : '0)));

    // Only a caching requester is granted, and every grant asks for a CompAck
    a_grant_cache : assert (!granted || cache_req);
    a_grant_compack : assert (compack == granted);
    a_grant_message : assert (!granted || data_rsp || fwd || (rsp && (rsp_opcode == RSP_UPG_ACK)));

    // Forwards go to the recorded owner, never to the requester
    a_fwd_owner :
    assert (!fwd || (!holders_unknown && (prev_state == DIR_E) &&
                                   ((prev_vec & fwd_bit) != '0) && (fwd_tgt < 5'd16)));
    a_fwd_not_req : assert (!fwd || ((fwd_bit & req_bit) == '0));

    // InvAcks go to the requester, one per invalidated sharer
    a_inv_sharers : assert ((inv_vec & ~prev_vec) == '0);
    a_inv_not_req : assert ((inv_vec & req_bit) == '0);
    a_ack_count : assert (int'(ack_cnt) == inv_count);

    // Unknown holders are all written back and invalidated
    a_unknown_all : assert (!unknown || (invwb_vec == '1));
  end

  // Reached: a ReadUnique invalidating two sharers, a forward that keeps the owner, an Upgrade
  // from the owner and a broadcast for unknown holders
  always_comb begin
    c_unique_two_acks : cover ((req_opcode == REQ_READ_UNIQUE) && (ack_cnt == 5'd2));
    c_fwd_shared : cover (fwd && (fwd_opcode == SNP_FWD_SHARED));
    c_upgrade_owner : cover ((req_opcode == REQ_UPGRADE) && proto_err && compack);
    c_unknown_read : cover (unknown && (req_opcode == REQ_READ_SHARED));
  end

endmodule
