// Directory decision table for one lookup.
// It maps the request and the line's previous directory state to the next state and to the
// flags the tracker, snoop engine and memory interface act on. Each request type has its own
// row group. When the holders are unknown every cache is written back and invalidated, and the
// row is then decided as if the line were in I.
module wf_dir_decide
  import wf_pkg::*;
(
    input req_opcode_e req_opcode,
    input agent_id_t   req_agent,
    input dir_state_e  prev_state,
    input agent_vec_t  prev_vec,
    input logic        holders_unknown,

    output logic         take_way,
    output logic         proto_err,
    output dir_state_e   next_state,
    output agent_vec_t   next_vec,
    output logic         mem_data,
    output grant_state_e grant_state,
    output ack_cnt_t     ack_cnt,
    output logic         fwd,
    output snp_opcode_e  fwd_opcode,
    output agent_id_t    fwd_tgt,
    output agent_vec_t   inv_vec,
    output agent_vec_t   invwb_vec,
    output logic         rsp,
    output rsp_opcode_e  rsp_opcode,
    output logic         data_rsp,
    output logic         pull,
    output logic         compack,
    output logic         mem_write,
    output logic         unknown
);

  localparam int unsigned OWNER_W = $clog2(NUM_CACHE_AGENTS);

  logic                     cache_req;
  logic                     unique_req;
  agent_vec_t               req_bit;
  dir_state_e               state;
  agent_vec_t               vec;
  logic                     hit;
  logic                     owner_is_req;
  logic                     sharer_is_req;
  logic       [OWNER_W-1:0] owner_index;
  agent_vec_t               sharers_other;
  logic                     row_known;

  // Requester
  assign cache_req     = (req_agent < agent_id_t'(NUM_CACHE_AGENTS));
  assign unique_req    = (req_opcode == REQ_READ_UNIQUE);
  assign req_bit       = cache_req ? agent_vec_t'(1) << req_agent[OWNER_W-1:0] : '0;

  // State the rows see
  assign hit           = (prev_state != DIR_I);
  assign state         = holders_unknown ? DIR_I : prev_state;
  assign vec           = holders_unknown ? '0 : prev_vec;
  assign owner_is_req  = (state == DIR_E) && ((vec & req_bit) != '0);
  assign sharer_is_req = (state == DIR_S) && ((vec & req_bit) != '0);
  assign sharers_other = vec & ~req_bit;

  always_comb begin
    owner_index = '0;
    for (int unsigned bit_index = 0; bit_index < OWNER_W; bit_index++) begin
      for (int unsigned agent = 0; agent < NUM_CACHE_AGENTS; agent++) begin
        if (agent[bit_index]) begin
          owner_index[bit_index] = owner_index[bit_index] | vec[agent];
        end
      end
    end
  end

  // Decision
  always_comb begin
    take_way    = 1'b0;
    proto_err   = 1'b0;
    next_state  = state;
    next_vec    = vec;
    mem_data    = 1'b0;
    grant_state = GS_I;
    fwd         = 1'b0;
    fwd_opcode  = SNP_FWD_SHARED;
    fwd_tgt     = '0;
    inv_vec     = '0;
    invwb_vec   = '0;
    rsp         = 1'b0;
    rsp_opcode  = RSP_COMP_ACK;
    data_rsp    = 1'b0;
    pull        = 1'b0;
    compack     = 1'b0;
    mem_write   = 1'b0;
    unknown     = 1'b0;
    row_known   = 1'b0;

    case (req_opcode)

      // ReadShared and ReadUnique
      REQ_READ_SHARED, REQ_READ_UNIQUE: begin
        proto_err = !cache_req || owner_is_req;
        row_known = cache_req;
        if (cache_req) begin
          take_way = 1'b1;
          compack  = 1'b1;
          if ((state == DIR_E) && !owner_is_req) begin
            fwd         = 1'b1;
            fwd_tgt     = agent_id_t'(owner_index);
            fwd_opcode  = unique_req ? SNP_FWD_UNIQUE : SNP_FWD_SHARED;
            grant_state = unique_req ? GS_E : GS_S;
            next_state  = unique_req ? DIR_E : DIR_S;
            next_vec    = unique_req ? req_bit : (vec | req_bit);
          end else if ((state == DIR_S) && !unique_req) begin
            mem_data    = 1'b1;
            data_rsp    = 1'b1;
            grant_state = GS_S;
            next_state  = DIR_S;
            next_vec    = vec | req_bit;
          end else if (state == DIR_S) begin
            mem_data    = 1'b1;
            data_rsp    = 1'b1;
            grant_state = GS_E;
            inv_vec     = sharers_other;
            next_state  = DIR_E;
            next_vec    = req_bit;
          end else begin
            // I, or the requester already listed as owner (logged, served as I)
            mem_data    = 1'b1;
            data_rsp    = 1'b1;
            grant_state = GS_E;
            next_state  = DIR_E;
            next_vec    = req_bit;
          end
        end
      end

      // Upgrade
      REQ_UPGRADE: begin
        proto_err = !cache_req || owner_is_req;
        row_known = cache_req;
        rsp       = 1'b1;
        if (sharer_is_req || owner_is_req) begin
          take_way    = 1'b1;
          compack     = 1'b1;
          rsp_opcode  = RSP_UPG_ACK;
          grant_state = GS_E;
          inv_vec     = sharers_other;
          next_state  = DIR_E;
          next_vec    = req_bit;
        end else begin
          rsp_opcode = RSP_UPG_FAIL;
        end
      end

      // Victims never install a line, so they never take a new way or park
      REQ_VICTIM_CLEAN, REQ_VICTIM_DIRTY: begin
        proto_err  = !cache_req;
        row_known  = cache_req;
        rsp        = 1'b1;
        rsp_opcode = RSP_VIC_ACK;
        if (owner_is_req) begin
          take_way   = 1'b1;
          pull       = (req_opcode == REQ_VICTIM_DIRTY);
          mem_write  = (req_opcode == REQ_VICTIM_DIRTY);
          next_state = DIR_I;
          next_vec   = '0;
        end else if (sharer_is_req) begin
          take_way   = 1'b1;
          next_state = (sharers_other == '0) ? DIR_I : DIR_S;
          next_vec   = sharers_other;
        end
      end

      // Atomics and I/O requests are not decided here yet and leave the entry as it is
      default: begin
      end
    endcase

    // The broadcast. A hit way is rewritten to what the row leaves, I unless it installs.
    if (holders_unknown && row_known) begin
      unknown   = 1'b1;
      invwb_vec = '1;
      take_way  = take_way || hit;
    end
  end

  wf_dir_popcount u_ack_count (
      .vec  (inv_vec),
      .count(ack_cnt)
  );

endmodule
