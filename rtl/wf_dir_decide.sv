// Directory decision table for one lookup.
// It maps the request and the line's previous directory state to the next state and to the
// flags the tracker, snoop engine and memory interface act on. ReadShared, ReadUnique, atomics
// and I/O requests are decided here so far; every other request leaves the entry as it is
// and raises no flag.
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
  logic                     read_req;
  logic                     supported;
  logic                     unique_req;
  agent_vec_t               req_bit;
  logic                     owner_is_req;
  logic       [OWNER_W-1:0] owner_index;
  agent_vec_t               sharers_other;
  logic                     atomic_req;
  logic                     io_read_req;
  logic                     io_write_req;

  // Requester
  assign cache_req  = (req_agent < agent_id_t'(NUM_CACHE_AGENTS));
  assign read_req   = (req_opcode == REQ_READ_SHARED) || (req_opcode == REQ_READ_UNIQUE);
  assign unique_req = (req_opcode == REQ_READ_UNIQUE);
  assign req_bit    = cache_req ? agent_vec_t'(1) << req_agent[OWNER_W-1:0] : '0;
  assign supported  = read_req && cache_req;

  // Atomics and I/O requests, whose sources the ingress has already checked
  assign atomic_req   = (req_opcode == REQ_ATOMIC);
  assign io_read_req  = (req_opcode == REQ_IO_READ);
  assign io_write_req = (req_opcode == REQ_IO_WRITE) || (req_opcode == REQ_IO_WRITE_PARTIAL);

  // Owner and other sharers
  assign owner_is_req  = (prev_state == DIR_E) && ((prev_vec & req_bit) != '0);
  assign sharers_other = prev_vec & ~req_bit;

  always_comb begin
    owner_index = '0;
    for (int unsigned bit_index = 0; bit_index < OWNER_W; bit_index++) begin
      for (int unsigned agent = 0; agent < NUM_CACHE_AGENTS; agent++) begin
        if (agent[bit_index]) begin
          owner_index[bit_index] = owner_index[bit_index] | prev_vec[agent];
        end
      end
    end
  end

  // Decision
  always_comb begin
    take_way    = supported;
    proto_err   = read_req && (!cache_req || owner_is_req);
    next_state  = prev_state;
    next_vec    = prev_vec;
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

    if (supported) begin
      compack = 1'b1;
      if (holders_unknown) begin
        // Every cache may hold the line, so all are invalidated with writeback before the grant
        unknown    = 1'b1;
        invwb_vec  = '1;
        mem_data   = 1'b1;
        data_rsp   = 1'b1;
        grant_state = GS_E;
        next_state = DIR_E;
        next_vec   = req_bit;
      end else if ((prev_state == DIR_E) && !owner_is_req) begin
        fwd         = 1'b1;
        fwd_tgt     = agent_id_t'(owner_index);
        fwd_opcode  = unique_req ? SNP_FWD_UNIQUE : SNP_FWD_SHARED;
        grant_state = unique_req ? GS_E : GS_S;
        next_state  = unique_req ? DIR_E : DIR_S;
        next_vec    = unique_req ? req_bit : (prev_vec | req_bit);
      end else if ((prev_state == DIR_S) && !unique_req) begin
        mem_data = 1'b1;
        data_rsp = 1'b1;
        grant_state = GS_S;
        next_state = DIR_S;
        next_vec = prev_vec | req_bit;
      end else if (prev_state == DIR_S) begin
        mem_data   = 1'b1;
        data_rsp   = 1'b1;
        grant_state = GS_E;
        inv_vec    = sharers_other;
        next_state = DIR_E;
        next_vec   = req_bit;
      end else begin
        // I, or the requester already listed as owner (logged, served as I)
        mem_data = 1'b1;
        data_rsp = 1'b1;
        grant_state = GS_E;
        next_state = DIR_E;
        next_vec = req_bit;
      end
    end

    // Atomics and I/O writes invalidate every holder with writeback and leave the line I. An
    // owner may be dirty, so an atomic reads memory only after the owner answers clean, which
    // the tracker does on its own from the previous state. The way is written only on a hit.
    if (atomic_req || io_write_req) begin
      take_way   = (prev_state != DIR_I);
      next_state = DIR_I;
      next_vec   = '0;
      invwb_vec  = holders_unknown ? '1 : prev_vec;
      unknown    = holders_unknown;
      pull       = 1'b1;
      mem_write  = 1'b1;
      if (atomic_req) begin
        mem_data = holders_unknown || (prev_state != DIR_E);
        data_rsp = 1'b1;
      end else begin
        rsp        = 1'b1;
        rsp_opcode = RSP_COMP;
      end
    end

    // I/O reads leave the directory as it is. An owner forwards once and keeps its state.
    if (io_read_req) begin
      data_rsp = 1'b1;
      if (holders_unknown) begin
        take_way   = (prev_state != DIR_I);
        unknown    = 1'b1;
        invwb_vec  = '1;
        mem_data   = 1'b1;
        next_state = DIR_I;
        next_vec   = '0;
      end else if (prev_state == DIR_E) begin
        fwd        = 1'b1;
        fwd_tgt    = agent_id_t'(owner_index);
        fwd_opcode = SNP_FWD_ONCE;
        data_rsp   = 1'b0;
      end else begin
        mem_data = 1'b1;
      end
    end
  end

  wf_dir_popcount u_ack_count (
      .vec  (inv_vec),
      .count(ack_cnt)
  );

endmodule
