// One tracker entry: the request, its place in the line chain and the flags that hold it.
// The commit result sets a flag for every event the transaction still waits for, completion
// needs all of them clear, and release also waits for the memory interface to let go of the
// slot. Memory reads are tracked one at a time, so a second read waits for the first to finish.
// An entry taken by an eviction only lends its data slot and is released when the eviction ends.
module wf_trk_entry
  import wf_pkg::*;
#(
    // A kill also takes the line's speculative data. An MD writeback changes no data byte, so in
    // MD a kill only makes the metadata stale.
    parameter bit KILL_DATA = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Allocation and chain
    input  logic       alloc,
    // Class and pool are charged by the pool accounting
    /* verilator lint_off UNUSEDSIGNAL */
    input  ing_req_t   alloc_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pool_e      alloc_pool,
    input  logic       alloc_head,
    input  logic       alloc_linked,
    input  logic       alloc_ordered,
    input  logic       alloc_spec,
    input  logic       alloc_lk_taken,
    input  logic       alloc_rd_taken,
    input  line_addr_t search_line,
    output logic       search_match,
    input  logic       link,
    input  trk_id_t    link_id,
    input  logic       wake,
    input  logic       defer_link,
    input  logic       defer_head,
    input  line_addr_t defer_line,
    output logic       defer_match,
    input  logic       io_lookup,
    input  logic       io_turn,
    input  logic       kill_valid,
    input  line_addr_t kill_line,
    output logic       kill_hit,

    // Eviction
    input logic       evc_take,
    input line_addr_t evc_line,
    input pool_e      evc_pool,
    input logic       evc_free,

    // Commit, completion and release
    input logic        res,
    // The directory location and vectors are for the directory and snoop engine
    /* verilator lint_off UNUSEDSIGNAL */
    input dir_result_t res_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // MD: a provisional result holds the data until the confirmation or the next result
    input logic        res_prov,
    input logic        confirm,
    input logic        cmpl_take,
    input logic        rel_take,

    // Scheduler takes and port events
    input logic lk_take,
    input logic lk_reissue,
    input logic rd_take,
    input logic rd_acc,
    input logic rd_data,
    input logic rd_done,
    input logic drop_take,
    input logic wr_take,
    input logic wr_held,
    input logic wr_free,
    input logic dat_take,
    input logic dat_sent,
    input logic rsp_take,
    input logic pull_acc,
    input logic rsp_acc,
    input logic ack,
    input logic snp_done,
    input logic snp_dirty,
    input logic pull_valid,
    input logic pull_beat,
    input logic atm_room,
    input logic atm_take,
    input logic atm_done,
    input logic atm_err,

    // MD: the pipeline asks for the read of a head that waits for its metadata
    input  logic early_rd,
    output logic early_rd_ok,

    // State
    output logic                     valid,
    output logic                     head,
    output logic                     tail,
    output logic                     committed,
    output logic                     prov,
    output logic                     completed,
    output logic                     succ_valid,
    output trk_id_t                  succ,
    output line_addr_t               line,
    output req_opcode_e              opcode,
    output agent_id_t                agent,
    output agent_txn_t               txn,
    output pool_e                    pool,
    output grant_state_e             grant,
    output ack_cnt_t                 ack_cnt,
    output rsp_opcode_e              rsp_opcode,
    output logic                     rd_spec,
    output logic                     ack_wait,
    output logic                     pull_open,
    output logic         [BEATS-1:0] pull_beats,
    output logic                     rsp_pull,
    output logic                     rd_busy,
    output logic                     evc,
    output logic                     unlinked,
    output atm_op_t                  atm_op,
    output line_ofs_t                atm_offset,

    // Scheduler candidates
    output logic cand_lk,
    output logic cand_rd,
    output logic cand_drop,
    output logic cand_wr,
    output logic cand_dat,
    output logic cand_rsp,
    output logic cand_atm,
    output logic cand_cmpl,
    output logic cand_rel,
    output logic cand_rel_next
);

  // Progress flags of the entry; every flag is zero when the entry is free
  typedef struct packed {
    logic             valid;
    logic             head;
    logic             tail;
    logic             succ_valid;
    logic             lk_pend;
    logic             committed;
    logic             completed;
    logic             rd_pend;
    logic             rd_spec;
    logic             rd_busy;
    logic             rd_acc;
    logic             rd_live;
    logic             rd_seen;
    logic             rd_want;
    logic             drop_pend;
    logic             dat_in;
    logic             mem_need;
    logic             hu_read;
    logic             dat_pend;
    logic             dat_wait;
    logic             ack_wait;
    logic             snp_wait;
    logic             pull_rsp_pend;
    logic             pull_rsp_wait;
    logic             rsp_pend;
    logic             rsp_wait;
    logic             pull_wait;
    logic [BEATS-1:0] pull_beats;
    logic             wr_want;
    logic             wr_held;
    logic             wr_free;
    logic             evc;
    logic             unlinked;
    logic             io_ordered;
    logic             pull_late;
    logic             atm_pend;
    logic             atm_wait;
    logic             atm_err;
    logic             dat_after_wr;
    logic             prov;
  } entry_flags_t;

  entry_flags_t flags_q;
  entry_flags_t flags_n;

  // Request fields
  line_addr_t line_q;
  req_opcode_e opcode_q;
  agent_id_t agent_q;
  agent_txn_t txn_q;
  pool_e pool_q;
  grant_state_e grant_q;
  ack_cnt_t ack_cnt_q;
  rsp_opcode_e rsp_opcode_q;
  trk_id_t succ_q;
  atm_op_t atm_op_q;
  line_ofs_t atm_offset_q;
  logic atomic_res;
  logic io_write_res;

  logic rd_unwanted;
  logic rsp_final;
  logic answered;

  // An entry leaves its chain once every answer is in, ahead of its completion pick. It has
  // nothing left to send, and its busy way stays set in the directory until the report.
  assign search_match = flags_q.valid && !flags_q.completed && !answered && !flags_q.unlinked &&
      (line_q == search_line);
  assign defer_match = flags_q.valid && !flags_q.completed && !answered && !flags_q.unlinked &&
      (line_q == defer_line);
  assign kill_hit = kill_valid && flags_q.valid && (!flags_q.committed || flags_q.prov)
      && (line_q == kill_line);

  // The pull goes out at commit. The final response waits for the pulled data, the snoop
  // answers and a held write, and a final DATA_PULL would only repeat the pull.
  assign rsp_final = res_data.rsp && (res_data.rsp_opcode != RSP_DATA_PULL);

  assign atomic_res = (res_data.opcode == REQ_ATOMIC);
  assign io_write_res = (res_data.opcode == REQ_IO_WRITE) ||
      (res_data.opcode == REQ_IO_WRITE_PARTIAL);

  assign rd_unwanted = (KILL_DATA && kill_hit)
      || (res && (!res_data.mem_data || res_data.holders_unknown));

  always_comb begin
    flags_n = flags_q;

    // Chain. An I/O write linked late joins as the tail, and as head when its line is idle.
    if (defer_link) begin
      flags_n.unlinked = 1'b0;
      flags_n.tail     = 1'b1;
      if (defer_head) begin
        flags_n.head    = 1'b1;
        flags_n.lk_pend = 1'b1;
      end
    end
    if (link) begin
      flags_n.tail       = 1'b0;
      flags_n.succ_valid = 1'b1;
    end
    if (wake) begin
      flags_n.head    = 1'b1;
      flags_n.lk_pend = 1'b1;
    end
    // A parked lookup whose park table row was lost is looked up again from this entry
    if (lk_reissue) begin
      flags_n.lk_pend = 1'b1;
    end
    if (lk_take) begin
      flags_n.lk_pend = 1'b0;
    end

    // Commit
    if (res) begin
      flags_n.committed = 1'b1;
      flags_n.dat_pend = res_data.data_rsp;
      flags_n.dat_wait = res_data.data_rsp;
      flags_n.ack_wait = res_data.compack;
      flags_n.snp_wait = res_data.fwd || (res_data.invwb_vec != '0) || res_data.holders_unknown;
      flags_n.pull_rsp_pend = res_data.pull;
      flags_n.pull_rsp_wait = res_data.pull;
      flags_n.rsp_pend = rsp_final;
      flags_n.rsp_wait = rsp_final;
      flags_n.pull_wait = res_data.pull;
      flags_n.pull_beats = '0;
      flags_n.wr_want = res_data.mem_write;
      flags_n.hu_read = res_data.holders_unknown && res_data.mem_data;

      // An atomic reads memory after an owner's clean answer. An I/O write pulls its data only
      // once every holder has answered, so pulled bytes land over a dirty line, never under it.
      if (atomic_res && !res_data.holders_unknown && (res_data.prev_state == DIR_E)) begin
        flags_n.hu_read = 1'b1;
      end
      flags_n.pull_late    = io_write_res;
      flags_n.atm_pend     = atomic_res;
      flags_n.atm_wait     = atomic_res;
      flags_n.dat_after_wr = atomic_res;
      flags_n.prov         = res_prov;
    end
    if (confirm) begin
      flags_n.prov = 1'b0;
    end

    // Atomic operation; a malformed one answers RSP_ERR instead of COMP_DATA
    if (atm_take) begin
      flags_n.atm_pend = 1'b0;
    end
    if (atm_done) begin
      flags_n.atm_wait = 1'b0;
      if (atm_err) begin
        flags_n.atm_err  = 1'b1;
        flags_n.dat_pend = 1'b0;
        flags_n.dat_wait = 1'b0;
        flags_n.rsp_pend = 1'b1;
        flags_n.rsp_wait = 1'b1;
      end
    end

    // Memory read port and returns
    if (rd_take) begin
      flags_n.rd_pend = 1'b0;
      flags_n.rd_busy = 1'b1;
    end
    if (rd_acc) begin
      flags_n.rd_acc = 1'b1;
    end
    if (rd_data) begin
      flags_n.rd_seen = 1'b1;
      if (flags_q.rd_live) begin
        flags_n.dat_in = 1'b1;
      end
    end
    if (rd_done) begin
      flags_n.rd_busy   = 1'b0;
      flags_n.rd_acc    = 1'b0;
      flags_n.rd_seen   = 1'b0;
      flags_n.drop_pend = 1'b0;
    end
    if (drop_take) begin
      flags_n.drop_pend = 1'b0;
    end

    // A read-type head without a read of its own reads before its commit, like a speculative read
    if (early_rd && early_rd_ok && !flags_q.rd_live) begin
      flags_n.rd_pend = 1'b1;
      flags_n.rd_spec = 1'b1;
      flags_n.rd_live = 1'b1;
      flags_n.dat_in  = 1'b0;
    end

    // Speculative data made unusable by an eviction or not needed by the commit.
    // A read still in the array is cancelled, one already issued is dropped once.
    if (rd_unwanted) begin
      flags_n.rd_live = 1'b0;
      flags_n.dat_in  = 1'b0;
      if (flags_n.rd_pend) begin
        flags_n.rd_pend = 1'b0;
      end else if (flags_n.rd_busy && !flags_n.rd_seen && flags_q.rd_live) begin
        flags_n.drop_pend = 1'b1;
      end
    end

    // Memory data needed after commit
    if (res) begin
      flags_n.mem_need = res_data.mem_data && !res_data.holders_unknown;
      if (res_data.mem_data && !res_data.holders_unknown && !flags_n.rd_live) begin
        flags_n.rd_want = 1'b1;
      end
    end

    // Home-collected snoop responses
    if (snp_done) begin
      flags_n.snp_wait = 1'b0;
      if (snp_dirty) begin
        flags_n.wr_want = 1'b1;
      end else if (flags_q.hu_read) begin
        flags_n.mem_need = 1'b1;
        flags_n.rd_want  = 1'b1;
      end
    end

    // Post-commit read, once no earlier read of this entry is in flight
    if (flags_n.rd_want && !flags_n.rd_busy && !flags_n.rd_pend) begin
      flags_n.rd_want = 1'b0;
      flags_n.rd_pend = 1'b1;
      flags_n.rd_spec = 1'b0;
      flags_n.rd_live = 1'b1;
      flags_n.dat_in  = 1'b0;
    end

    // Responses, CompAck, pulled data and memory write
    if (dat_take) begin
      flags_n.dat_pend = 1'b0;
    end
    if (dat_sent) begin
      flags_n.dat_wait = 1'b0;
    end
    if (ack) begin
      flags_n.ack_wait = 1'b0;
    end
    if (rsp_take) begin
      if (flags_q.pull_rsp_pend) begin
        flags_n.pull_rsp_pend = 1'b0;
      end else begin
        flags_n.rsp_pend = 1'b0;
      end
    end
    if (pull_acc) begin
      flags_n.pull_rsp_wait = 1'b0;
    end
    if (rsp_acc) begin
      flags_n.rsp_wait = 1'b0;
    end
    if (pull_valid) begin
      flags_n.pull_beats[pull_beat] = 1'b1;
      if (flags_n.pull_beats == '1) begin
        flags_n.pull_wait = 1'b0;
      end
    end
    if (wr_take) begin
      flags_n.wr_want = 1'b0;
      flags_n.wr_held = 1'b1;
      flags_n.wr_free = 1'b1;
    end
    if (wr_held) begin
      flags_n.wr_held = 1'b0;
    end
    if (wr_free) begin
      flags_n.wr_free = 1'b0;
    end

    // Completion and release
    if (cmpl_take) begin
      flags_n.completed = 1'b1;
    end
    if (rel_take) begin
      flags_n = '0;
    end

    // An eviction entry ignores every flow event and waits for its release
    if (flags_q.evc) begin
      flags_n = flags_q;
      if (evc_free) begin
        flags_n = '0;
      end
    end

    // It is born completed, so the chain search and the kill never see it
    if (evc_take) begin
      flags_n           = '0;
      flags_n.valid     = 1'b1;
      flags_n.committed = 1'b1;
      flags_n.completed = 1'b1;
      flags_n.evc       = 1'b1;
    end

    // Allocation
    if (alloc) begin
      flags_n            = '0;
      flags_n.valid      = 1'b1;
      flags_n.unlinked   = !alloc_linked;
      flags_n.io_ordered = alloc_ordered;
      flags_n.head       = alloc_linked && alloc_head;
      flags_n.tail       = alloc_linked;
      flags_n.lk_pend    = alloc_linked && alloc_head && !alloc_lk_taken;
      flags_n.rd_pend    = alloc_spec && !alloc_rd_taken;
      flags_n.rd_spec    = alloc_spec;
      flags_n.rd_busy    = alloc_spec && alloc_rd_taken;
      flags_n.rd_live    = alloc_spec;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_q <= '0;
    end else begin
      flags_q <= flags_n;
    end
  end

  // Small control fields are reset, the wide request fields are qualified by valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_q <= POOL_SHARED;
      succ_q <= '0;
    end else begin
      if (alloc) begin
        pool_q <= alloc_pool;
      end else if (evc_take) begin
        pool_q <= evc_pool;
      end
      if (link) begin
        succ_q <= link_id;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (evc_take) begin
      line_q <= evc_line;
    end
    if (alloc) begin
      line_q   <= alloc_req.msg.addr[ADDR_W-1:LINE_OFS_W];
      opcode_q <= alloc_req.msg.opcode;
      agent_q  <= alloc_req.msg.src;
      txn_q    <= alloc_req.msg.txn;
    end
  end

  // Atomic operation and word, for the operand table
  always_ff @(posedge clk) begin
    if (alloc) begin
      atm_op_q     <= alloc_req.msg.atomic_op;
      atm_offset_q <= alloc_req.msg.addr[LINE_OFS_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (res) begin
      grant_q      <= res_data.grant_state;
      ack_cnt_q    <= res_data.ack_cnt;
      rsp_opcode_q <= res_data.rsp_opcode;
    end
  end

  // The ask is also taken when the entry's speculative read is still live and has not reached the
  // memory interface, because that read brings the metadata
  assign early_rd_ok = flags_q.head && !flags_q.committed && !flags_q.evc
      && ((!flags_q.rd_pend && !flags_q.rd_busy && !flags_q.rd_live)
      || (flags_q.rd_live && flags_q.rd_spec && !flags_q.rd_acc
      && (flags_q.rd_pend || flags_q.rd_busy))) && ((opcode_q == REQ_READ_SHARED)
      || (opcode_q == REQ_READ_UNIQUE) || (opcode_q == REQ_IO_READ) || (opcode_q == REQ_ATOMIC));

  // State out
  assign valid = flags_q.valid;
  assign head = flags_q.head;
  assign tail = flags_q.tail;
  assign committed = flags_q.committed;
  assign prov = flags_q.prov;
  assign completed = flags_q.completed;
  assign succ_valid = flags_q.succ_valid;
  assign succ = succ_q;
  assign line = line_q;
  assign opcode = opcode_q;
  assign agent = agent_q;
  assign txn = txn_q;
  assign pool = pool_q;
  assign grant = grant_q;
  assign ack_cnt = ack_cnt_q;
  assign rsp_opcode = flags_q.atm_err ? RSP_ERR : rsp_opcode_q;
  assign rd_spec = flags_q.rd_spec;
  assign ack_wait = flags_q.ack_wait;
  assign pull_open = flags_q.pull_wait && !flags_q.pull_rsp_wait;
  assign pull_beats = flags_q.pull_beats;
  assign rsp_pull = flags_q.pull_rsp_pend;
  assign rd_busy = flags_q.rd_busy;
  assign evc = flags_q.evc;
  assign unlinked = flags_q.unlinked;
  assign atm_op = atm_op_q;
  assign atm_offset = atm_offset_q;

  // Candidates. A drop picked in the cycle its read data lands is squashed by the tracker. An
  // ordered I/O write looks up only once its agent's preceding write has committed.
  assign cand_lk = flags_q.lk_pend && (!flags_q.io_ordered || io_lookup);
  assign cand_rd = flags_q.rd_pend;
  assign cand_drop = flags_q.drop_pend && flags_q.rd_acc && !flags_q.rd_seen;
  // An ordered I/O write hands its data over only in its agent's turn. An atomic writes memory
  // once its result is in the slot, and answers once that write is held.
  assign cand_wr = flags_q.wr_want && !flags_q.pull_wait && !flags_q.snp_wait
      && !flags_q.atm_wait && (!flags_q.io_ordered || io_turn);
  assign cand_dat = flags_q.dat_pend && !flags_q.prov && (!flags_q.mem_need || flags_q.dat_in)
      && !flags_q.pull_wait && !flags_q.snp_wait && !flags_q.atm_wait
      && !(flags_q.dat_after_wr && (flags_q.wr_want || flags_q.wr_held));
  assign cand_rsp = !flags_q.prov && ((flags_q.pull_rsp_pend
      && !(flags_q.pull_late && flags_q.snp_wait) && !(flags_q.atm_wait && !atm_room))
      || (flags_q.rsp_pend && !flags_q.pull_rsp_pend && !flags_q.pull_wait && !flags_q.snp_wait
      && !flags_q.wr_want && !flags_q.wr_held));
  assign cand_atm = flags_q.atm_pend && !flags_q.pull_wait && !flags_q.snp_wait
      && !(flags_q.mem_need && !flags_q.dat_in);

  // A read still wanted or pending leaves mem_need set without data, so completion covers it
  assign answered = flags_q.committed && !flags_q.completed && !flags_q.dat_wait
      && !flags_q.ack_wait && !flags_q.snp_wait && !flags_q.rsp_wait && !flags_q.pull_wait
      && !flags_q.wr_want && !flags_q.wr_held && !(flags_q.mem_need && !flags_q.dat_in)
      && !flags_q.atm_wait && !flags_q.prov;
  assign cand_cmpl = answered;
  // Eviction entries are released on their own port and never by the pick
  assign cand_rel = flags_q.valid && flags_q.completed && !flags_q.rd_busy && !flags_q.wr_free
      && !flags_q.evc;
  assign cand_rel_next = flags_n.valid && flags_n.completed && !flags_n.rd_busy
      && !flags_n.wr_free && !flags_n.evc;

endmodule
