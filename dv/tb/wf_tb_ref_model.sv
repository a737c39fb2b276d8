// Transaction-level reference model of the home slice protocol

// Class members set and read through handles are linted as unused or undriven, and the
// classes share this file
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off DECLFILENAME */
package wf_tb_ref_model;
  import wf_pkg::*;
  import wf_tb_pkg::md_set_of_line;

  typedef logic [8*LINE_BYTES-1:0] line_data_t;

  // A whole data message, both beats
  typedef struct packed {
    agent_id_t        src;
    agent_id_t        tgt;
    dat_opcode_e      opcode;
    agent_txn_t       txn;
    trk_id_t          home_txn;
    grant_state_e     state;
    ack_cnt_t         ack_cnt;
    logic [BEATS-1:0] poison;
    line_be_t         be;
    line_data_t       data;
  } dat_line_t;

  // Cycles after an eviction's last answer in which the home may still count it in flight
  localparam int EVICT_TAIL = 8;

  // Decision table rows
  typedef enum int {
    ROW_RS_MISS    = 0,
    ROW_RS_SHARED  = 1,
    ROW_RS_FWD     = 2,
    ROW_RU_MISS    = 3,
    ROW_RU_SHARED  = 4,
    ROW_RU_FWD     = 5,
    ROW_READ_OWN   = 6,
    ROW_UPG_ACK    = 7,
    ROW_UPG_FAIL   = 8,
    ROW_VIC_OWNER  = 9,
    ROW_VIC_SHARER = 10,
    ROW_VIC_STALE  = 11,
    ROW_ATOMIC     = 12,
    ROW_IORD_MEM   = 13,
    ROW_IORD_FWD   = 14,
    ROW_IOWR       = 15,
    ROW_UNKNOWN    = 16,
    ROW_EVICT      = 17
  } row_e;
  localparam int NUM_ROWS = 18;

  // Fields of dir_result_t that a row fixes
  typedef struct packed {
    logic hit;
    logic prev;
    logic next;
    logic mem_data;
    logic grant;
    logic ack;
    logic fwd;
    logic inv;
    logic invwb;
    logic rsp;
    logic data_rsp;
    logic pull;
    logic compack;
    logic mem_write;
    logic holders_unknown;
  } dir_care_t;

  typedef struct packed {
    row_e        row;
    dir_result_t value;
    dir_care_t   care;
  } dir_expect_t;

  // Message codes for coverage: channel base plus the opcode on that channel
  /* verilator lint_off UNUSEDPARAM */
  localparam int MSG_SNP = 0;
  localparam int MSG_RSP_OUT = 16;
  localparam int MSG_DAT_OUT = 32;
  localparam int MSG_RSP_IN = 48;
  localparam int MSG_DAT_IN = 64;
  localparam int MSG_RETRY = 80;
  /* verilator lint_on UNUSEDPARAM */

  typedef enum int {
    TS_ARRIVED,
    TS_REJECTED,
    TS_RETRIED,
    TS_COMMITTED,
    TS_DONE
  } txn_status_e;

  // Helpers
  function automatic agent_vec_t agent_bit(agent_id_t agent);
    agent_vec_t vec;
    vec = '0;
    if (int'(agent) < NUM_CACHE_AGENTS) vec[agent[3:0]] = 1'b1;
    return vec;
  endfunction

  function automatic agent_id_t first_agent(agent_vec_t vec);
    for (int a = 0; a < NUM_CACHE_AGENTS; a++) if (vec[a]) return agent_id_t'(a);
    return '0;
  endfunction

  function automatic ack_cnt_t count_of(agent_vec_t vec);
    return ack_cnt_t'($countones(vec));
  endfunction

  function automatic req_class_e class_of(req_opcode_e opcode);
    case (opcode)
      REQ_VICTIM_CLEAN, REQ_VICTIM_DIRTY: return CLS_VICTIM;
      REQ_IO_READ, REQ_IO_WRITE, REQ_IO_WRITE_PARTIAL: return CLS_IO;
      default: return CLS_COH;
    endcase
  endfunction

  // Retry classes: the REQ class, except that I/O reads are retried and granted apart
  localparam int NUM_RETRY_CLS = 4;

  function automatic int retry_class_of(req_opcode_e opcode);
    return int'((opcode == REQ_IO_READ) ? CLS_IO_READ : class_of(opcode));
  endfunction

  function automatic string retry_class_name(int cls);
    req_class_e retry_cls;
    retry_cls = req_class_e'(cls);
    return retry_cls.name();
  endfunction

  // Caching agents send VICTIM and COH opcodes, I/O agents IO opcodes
  function automatic bit opcode_allowed(req_opcode_e opcode, agent_id_t src);
    if (int'(src) < NUM_CACHE_AGENTS) return class_of(opcode) != CLS_IO;
    if (int'(src) < NUM_AGENTS) return class_of(opcode) == CLS_IO;
    return 1'b0;
  endfunction

  // An atomic whose operation code is 7 or whose PA[2:0] is not zero
  function automatic bit malformed_atomic(req_msg_t msg);
    return msg.opcode == REQ_ATOMIC && (msg.atomic_op == 3'd7 || msg.addr[2:0] != 3'd0);
  endfunction

  // Opcodes that may carry a speculative memory read from allocation
  function automatic bit reads_at_alloc(req_opcode_e opcode);
    return opcode inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_IO_READ, REQ_ATOMIC};
  endfunction

  function automatic line_addr_t line_of_addr(addr_t addr);
    return addr[ADDR_W-1:LINE_OFS_W];
  endfunction

  function automatic line_be_t word_mask(addr_t addr);
    line_be_t mask;
    mask = '0;
    mask[addr[5:3]*8+:8] = 8'hff;
    return mask;
  endfunction

  function automatic line_data_t merge_bytes(line_data_t base, line_data_t over, line_be_t mask);
    line_data_t result;
    result = base;
    for (int b = 0; b < LINE_BYTES; b++) if (mask[b]) result[b*8+:8] = over[b*8+:8];
    return result;
  endfunction

  function automatic logic [63:0] atomic_result(atomic_op_e op, logic [63:0] old,
                                                logic [63:0] operand, logic [63:0] compare);
    case (op)
      ATM_ADD:  return old + operand;
      ATM_SWAP: return operand;
      ATM_CAS:  return (old == compare) ? operand : old;
      ATM_SMIN: return ($signed(old) < $signed(operand)) ? old : operand;
      ATM_SMAX: return ($signed(old) > $signed(operand)) ? old : operand;
      ATM_UMIN: return (old < operand) ? old : operand;
      ATM_UMAX: return (old > operand) ? old : operand;
      default:  return old;
    endcase
  endfunction

  // Messages as text
  function automatic string result_text(dir_result_t r);
    return $sformatf(
        {
          "trk %0d %s agent %0d txn %0d line %h hit %0d prev %s/%h next %s/%h mem_data %0d",
          " grant %s ack %0d fwd %0d %s to %0d inv %h invwb %h rsp %0d %s data_rsp %0d",
          " pull %0d compack %0d mem_write %0d holders_unknown %0d"
        },
        r.trk_id,
        r.opcode.name(),
        r.req_agent,
        r.req_txn,
        r.line_addr,
        r.hit,
        r.prev_state.name(),
        r.prev_vec,
        r.next_state.name(),
        r.next_vec,
        r.mem_data,
        r.grant_state.name(),
        r.ack_cnt,
        r.fwd,
        r.fwd_opcode.name(),
        r.fwd_tgt,
        r.inv_vec,
        r.invwb_vec,
        r.rsp,
        r.rsp_opcode.name(),
        r.data_rsp,
        r.pull,
        r.compack,
        r.mem_write,
        r.holders_unknown
    );
  endfunction

  function automatic string snp_text(snp_msg_t s);
    return $sformatf(
        "%s to %0d line %h home txn %0d requester %0d txn %0d %s ack %0d",
        s.opcode.name(),
        s.tgt,
        s.line_addr,
        s.home_txn,
        s.req_agent,
        s.req_txn,
        s.state.name(),
        s.ack_cnt
    );
  endfunction

  function automatic string rsp_text(rsp_msg_t r);
    return $sformatf(
        "%s from %0d to %0d txn %0d %s ack %0d",
        r.opcode.name(),
        r.src,
        r.tgt,
        r.txn,
        r.state.name(),
        r.ack_cnt
    );
  endfunction

  // Decision table of the protocol, one row per request type and directory state. Rows for
  // requests the slice does not build yet are kept and judged as soon as such a request commits.
  function automatic dir_expect_t decide(req_opcode_e opcode, agent_id_t req, dir_state_e state,
                                         agent_vec_t vec);
    dir_expect_t e;
    agent_vec_t req_bit;
    agent_vec_t others;
    bit owner_is_req;

    req_bit = agent_bit(req);
    others = vec & ~req_bit;
    owner_is_req = state == DIR_E && vec == req_bit && req_bit != '0;

    // defaults: nothing happens, state unchanged
    e = '0;
    e.row = ROW_UNKNOWN;
    e.value.opcode = opcode;
    e.value.req_agent = req;
    e.value.hit = state != DIR_I;
    e.value.prev_state = state;
    e.value.prev_vec = vec;
    e.value.next_state = state;
    e.value.next_vec = vec;
    e.value.grant_state = GS_I;
    e.value.fwd_opcode = SNP_FWD_SHARED;
    e.value.rsp_opcode = RSP_COMP_ACK;
    e.care = '1;
    e.care.grant = 1'b0;
    e.care.ack = 1'b0;

    case (opcode)
      // ReadShared and ReadUnique
      REQ_READ_SHARED, REQ_READ_UNIQUE: begin
        e.value.compack = 1'b1;
        e.care.grant = 1'b1;
        e.care.ack = 1'b1;
        if (owner_is_req) begin
          // protocol error, served as I from memory
          e.row = ROW_READ_OWN;
          e.value.mem_data = 1'b1;
          e.value.data_rsp = 1'b1;
          e.value.grant_state = GS_E;
          e.value.next_state = DIR_E;
          e.value.next_vec = req_bit;
        end else if (state == DIR_E) begin
          e.value.fwd = 1'b1;
          e.value.fwd_tgt = first_agent(vec);
          if (opcode == REQ_READ_SHARED) begin
            // a dirty owner also writes back, which D3 cannot know yet
            e.row = ROW_RS_FWD;
            e.value.fwd_opcode = SNP_FWD_SHARED;
            e.value.grant_state = GS_S;
            e.value.next_state = DIR_S;
            e.value.next_vec = vec | req_bit;
            e.care.mem_write = 1'b0;
          end else begin
            e.row = ROW_RU_FWD;
            e.value.fwd_opcode = SNP_FWD_UNIQUE;
            e.value.grant_state = GS_E;
            e.value.next_state = DIR_E;
            e.value.next_vec = req_bit;
          end
        end else if (state == DIR_S) begin
          e.value.mem_data = 1'b1;
          e.value.data_rsp = 1'b1;
          if (opcode == REQ_READ_SHARED) begin
            e.row = ROW_RS_SHARED;
            e.value.grant_state = GS_S;
            e.value.next_state = DIR_S;
            e.value.next_vec = vec | req_bit;
          end else begin
            e.row = ROW_RU_SHARED;
            e.value.grant_state = GS_E;
            e.value.inv_vec = others;
            e.value.ack_cnt = count_of(others);
            e.value.next_state = DIR_E;
            e.value.next_vec = req_bit;
          end
        end else begin
          e.row = (opcode == REQ_READ_SHARED) ? ROW_RS_MISS : ROW_RU_MISS;
          e.value.mem_data = 1'b1;
          e.value.data_rsp = 1'b1;
          e.value.grant_state = GS_E;
          e.value.next_state = DIR_E;
          e.value.next_vec = req_bit;
        end
      end

      // Upgrade, from a sharer or the recorded owner; the grant is checked on UPG_ACK itself
      REQ_UPGRADE: begin
        e.value.rsp = 1'b1;
        if ((state == DIR_S && (vec & req_bit) != '0) || owner_is_req) begin
          e.row = ROW_UPG_ACK;
          e.value.rsp_opcode = RSP_UPG_ACK;
          e.value.inv_vec = others;
          e.value.ack_cnt = count_of(others);
          e.value.compack = 1'b1;
          e.value.next_state = DIR_E;
          e.value.next_vec = req_bit;
          e.care.ack = 1'b1;
        end else begin
          e.row = ROW_UPG_FAIL;
          e.value.rsp_opcode = RSP_UPG_FAIL;
        end
      end

      // Victim
      REQ_VICTIM_CLEAN, REQ_VICTIM_DIRTY: begin
        e.value.rsp = 1'b1;
        e.value.rsp_opcode = RSP_VIC_ACK;
        if (owner_is_req) begin
          e.row = ROW_VIC_OWNER;
          e.value.pull = opcode == REQ_VICTIM_DIRTY;
          e.value.mem_write = opcode == REQ_VICTIM_DIRTY;
          e.value.next_state = DIR_I;
          e.value.next_vec = '0;
        end else if (state == DIR_S && (vec & req_bit) != '0) begin
          e.row = ROW_VIC_SHARER;
          e.value.next_state = (others == '0) ? DIR_I : DIR_S;
          e.value.next_vec = others;
        end else begin
          e.row = ROW_VIC_STALE;
        end
      end

      // Atomic: every holder is written back and invalidated, the result goes to memory. Under
      // an owner the old line is its dirty data, or memory read after its clean answer.
      REQ_ATOMIC: begin
        e.row = ROW_ATOMIC;
        e.value.invwb_vec = (state == DIR_I) ? '0 : vec;
        e.value.mem_data = state != DIR_E;
        e.value.pull = 1'b1;
        e.value.data_rsp = 1'b1;
        e.value.grant_state = GS_I;
        e.value.mem_write = 1'b1;
        e.value.next_state = DIR_I;
        e.value.next_vec = '0;
        e.care.grant = 1'b1;
        e.care.ack = 1'b1;
      end

      // I/O read: an owner forwards once and keeps its state
      REQ_IO_READ: begin
        e.care.grant = 1'b1;
        e.care.ack   = 1'b1;
        if (state == DIR_E) begin
          e.row = ROW_IORD_FWD;
          e.value.fwd = 1'b1;
          e.value.fwd_opcode = SNP_FWD_ONCE;
          e.value.fwd_tgt = first_agent(vec);
        end else begin
          e.row = ROW_IORD_MEM;
          e.value.mem_data = 1'b1;
          e.value.data_rsp = 1'b1;
        end
      end

      // I/O write: holders are written back and invalidated
      REQ_IO_WRITE, REQ_IO_WRITE_PARTIAL: begin
        e.row = ROW_IOWR;
        e.value.invwb_vec = (state == DIR_I) ? '0 : vec;
        e.value.pull = 1'b1;
        e.value.mem_write = 1'b1;
        e.value.rsp = 1'b1;
        e.value.rsp_opcode = RSP_COMP;
        e.value.next_state = DIR_I;
        e.value.next_vec = '0;
      end

      default: begin
        e.row = ROW_UNKNOWN;
      end
    endcase
    return e;
  endfunction

  // Holders unknown after an uncorrectable directory error: every caching agent is written back
  // and invalidated, and the request is then served as on an invalid line
  function automatic dir_expect_t decide_unknown(req_opcode_e opcode, agent_id_t req);
    dir_expect_t e;
    e = decide(opcode, req, DIR_I, '0);
    e.value.invwb_vec = '1;
    e.value.mem_data = 1'b0;
    e.value.holders_unknown = 1'b1;
    e.care.hit = 1'b0;
    e.care.prev = 1'b0;
    e.care.mem_data = 1'b0;
    return e;
  endfunction

  // One memory read seen on AXI
  class wf_ref_read;
    line_addr_t line;
    longint issue_cycle;
    bit done;
    line_data_t data;
    logic [BEATS-1:0] err;
    int owner;
    // presented before dirty data for the line reached the home, so it may miss that data
    bit stale;

    function new(line_addr_t line_addr, longint cycle);
      line = line_addr;
      issue_cycle = cycle;
      done = 1'b0;
      data = '0;
      err = '0;
      owner = -1;
      stale = 1'b0;
    endfunction
  endclass

  // One request, or one eviction, with what the home still owes for it
  class wf_ref_txn;
    int id;
    req_msg_t req;
    line_addr_t line;
    req_class_e cls;
    txn_status_e status;
    bit evict;
    longint arrive_cycle;
    longint commit_cycle;
    longint done_cycle;
    trk_id_t trk_id;
    dir_expect_t exp;
    wf_ref_txn passed_by;
    int depth_at_commit;

    // snoops and home-collected responses, per agent
    bit snp_due[NUM_CACHE_AGENTS];
    bit snp_sent[NUM_CACHE_AGENTS];
    snp_opcode_e snp_op[NUM_CACHE_AGENTS];
    bit resp_due[NUM_CACHE_AGENTS];

    // responses to the requester
    bit dat_due;
    bit ack_due;
    bit grant_sent;
    bit pull_due;
    bit wr_due;
    rsp_opcode_e rsp_q[$];
    bit err_due;

    longint resp_done_cycle;

    // An I/O write beyond its agent's limit of eight is served without order
    bit io_unordered;

    // the beat of the pulled data whose byte enables were stored with an injected error
    int be_error_beat;

    // data
    bit needs_read;
    wf_ref_read rd;
    bit have_dirty;
    line_data_t dirty_data;
    logic [BEATS-1:0] dirty_poison;
    bit have_wr;
    line_data_t wr_data;
    line_be_t wr_be;
    logic [BEATS-1:0] wr_poison;
    bit write_made;

    function new(int txn_id);
      id = txn_id;
      status = TS_ARRIVED;
      evict = 1'b0;
      passed_by = null;
      depth_at_commit = 0;
      dat_due = 1'b0;
      ack_due = 1'b0;
      grant_sent = 1'b0;
      pull_due = 1'b0;
      wr_due = 1'b0;
      err_due = 1'b0;
      be_error_beat = -1;
      needs_read = 1'b0;
      resp_done_cycle = 0;
      rd = null;
      have_dirty = 1'b0;
      have_wr = 1'b0;
      write_made = 1'b0;
      for (int a = 0; a < NUM_CACHE_AGENTS; a++) begin
        snp_due[a]  = 1'b0;
        snp_sent[a] = 1'b0;
        snp_op[a]   = SNP_INV;
        resp_due[a] = 1'b0;
      end
    endfunction

    function string name();
      if (evict) return $sformatf("eviction of line %h (home txn %0d)", line, trk_id);
      return $sformatf(
          "%s from agent %0d txn %0d line %h", req.opcode.name(), req.src, req.txn, line
      );
    endfunction

    // What the home still owes, for messages
    function string owed();
      string s;
      s = "";
      if (status == TS_ARRIVED) s = {s, " commit"};
      if (err_due) s = {s, " RSP_ERR"};
      for (int a = 0; a < NUM_CACHE_AGENTS; a++) begin
        if (snp_due[a]) s = {s, $sformatf(" %s to %0d", snp_op[a].name(), a)};
        if (resp_due[a]) s = {s, $sformatf(" response from %0d", a)};
      end
      if (dat_due) s = {s, " COMP_DATA"};
      if (pull_due) s = {s, " DATA_PULL"};
      if (wr_due) s = {s, " WR_DATA"};
      foreach (rsp_q[i]) s = {s, " ", rsp_q[i].name()};
      if (ack_due) s = {s, " COMP_ACK"};
      return s;
    endfunction

    // Messages to the requester that name its own txn
    function bit owes_requester();
      return dat_due || pull_due || wr_due || err_due || rsp_q.size() != 0;
    endfunction

    function bit all_resp_in();
      for (int a = 0; a < NUM_CACHE_AGENTS; a++) if (resp_due[a] || snp_due[a]) return 1'b0;
      return 1'b1;
    endfunction
  endclass

  // One line: directory state, chain in arrival order, memory traffic
  class wf_ref_line;
    line_addr_t line;
    dir_state_e state;
    agent_vec_t vec;
    wf_ref_txn chain[$];
    wf_ref_txn active;
    wf_ref_txn evict;

    // reads not yet tied to a request, and requests that may still own one
    wf_ref_read reads[$];
    wf_ref_txn spares[$];

    // dirty data owed to memory, oldest first
    line_data_t wq_data[$];
    line_be_t wq_mask[$];
    logic [BEATS-1:0] wq_poison[$];

    // WUSER poison of each AXI write, as the model expects it and as memory saw it, in write
    // order; an expected entry with X beats is not checked
    logic [BEATS-1:0] wuser_expected[$];
    logic [BEATS-1:0] wuser_seen[$];
    int same_data_credit;
    int axi_writes;
    bit axi_error;
    longint evict_end;
    int commits;

    function new(line_addr_t line_addr);
      line = line_addr;
      state = DIR_I;
      vec = '0;
      active = null;
      evict = null;
      commits = 0;
      same_data_credit = 0;
      axi_writes = 0;
      axi_error = 1'b0;
      evict_end = -1;
    endfunction

    function bit idle();
      return chain.size() == 0 && active == null && evict == null;
    endfunction
  endclass

  class wf_ref_model;
    // configuration
    bit sf_variant;
    slice_id_t slice_id;
    bit compack_home_txn;
    bit allow_stray_inbound;

    // uncorrectable directory errors: injections armed, and sets found degraded
    int ue_armed;
    // MD: the holders-unknown table may have overflowed, so any miss may broadcast
    bit md_unknown_any;
    // MD: INJECT.META armed, for the next lookup that decides from a metadata word in memory
    bit meta_armed;
    // INJECT.IO_BE armed: the beat of the next pulled line that takes the error. The model sees
    // a pulled line only once both beats are in, so the test names the beat that comes first.
    int io_be_beat;
    // INJECT.WQ_BE armed: lines whose next memory write must carry WUSER on both beats
    bit wq_be_lines[line_addr_t];
    // MD: lines whose memory metadata an injected committed-state error left uncorrectable, so
    // their next directory-cache miss must broadcast
    bit meta_bad_lines[line_addr_t];
    bit degraded[sf_set_t];

    // SF: the corrupted entry of a set until a lookup finds it, then the lines whose entry that
    // lookup dropped; and lookups by directory result, as the event counters see them
    line_addr_t ue_line[sf_set_t];
    // sets whose injected error went into way 0, a line the model does not place in ways
    bit ue_way0[sf_set_t];
    bit ue_lost[line_addr_t];
    int dir_hits;
    int dir_misses;

    // errors the ingress and the atomics unit must log for refused and malformed requests
    int err_slice_count;
    int err_proto_count;

    // specification state
    wf_ref_line lines[line_addr_t];
    wf_ref_txn by_key[int];
    wf_ref_txn by_trk[TRK_ENTRIES];
    int retry_wait[NUM_AGENTS][NUM_RETRY_CLS];
    int grants_avail[NUM_AGENTS][NUM_RETRY_CLS];
    io_seq_t next_comp_seq[NUM_IO_AGENTS];

    // memory contents as the AXI slave holds them
    line_data_t mem_shadow[line_addr_t];
    bit mem_unknown[line_addr_t];

    // results for the monitor
    string errors[$];
    int checks;
    longint now;
    int next_id;
    int outstanding;
    int commits;
    line_addr_t idle_lines[$];
    int vic_acked_agent[$];
    line_addr_t vic_acked_line[$];
    int row_hits[NUM_ROWS];

    // evictions seen at the ports, from the first INV_WB to the last answer
    int evictions_started;
    int evictions_open;
    int evictions_peak;

    // the transaction of the last message, for coverage
    bit last_msg_valid;
    dir_state_e last_msg_state;
    int last_msg_depth;

    // the last commit, for coverage
    row_e last_row;
    int last_depth;
    int last_occupancy;
    dir_state_e last_state;
    bit last_hit;

    function new(bit sf = 1'b1, slice_id_t slice = '0);
      sf_variant = sf;
      slice_id = slice;
      compack_home_txn = 1'b1;
      allow_stray_inbound = 1'b0;
      checks = 0;
      now = 0;
      next_id = 0;
      commits = 0;
      evictions_started = 0;
      evictions_peak = 0;
      last_msg_valid = 1'b0;
      foreach (row_hits[i]) row_hits[i] = 0;
      reset();
    endfunction

    // The memory contents before the slice writes a line
    virtual function line_data_t mem_initial(line_addr_t line_addr);
      return '0;
    endfunction

    // A reset loses every transaction and every directory entry. Memory keeps what reached it,
    // and lines with writes still on their way are unknown until read again.
    function void reset();
      foreach (lines[l]) begin
        if (lines[l].axi_writes != 0 || lines[l].wq_data.size() != 0) mem_unknown[l] = 1'b1;
      end
      lines.delete();
      by_key.delete();
      ue_armed = 0;
      md_unknown_any = 1'b0;
      meta_armed = 1'b0;
      io_be_beat = -1;
      wq_be_lines.delete();
      meta_bad_lines.delete();
      degraded.delete();
      ue_line.delete();
      ue_way0.delete();
      ue_lost.delete();
      dir_hits = 0;
      dir_misses = 0;
      err_slice_count = 0;
      err_proto_count = 0;
      for (int i = 0; i < TRK_ENTRIES; i++) by_trk[i] = null;
      for (int a = 0; a < NUM_AGENTS; a++) begin
        for (int c = 0; c < NUM_RETRY_CLS; c++) begin
          retry_wait[a][c]   = 0;
          grants_avail[a][c] = 0;
        end
      end
      for (int i = 0; i < NUM_IO_AGENTS; i++) next_comp_seq[i] = '0;
      outstanding = 0;
      evictions_open = 0;
      idle_lines.delete();
      vic_acked_agent.delete();
      vic_acked_line.delete();
    endfunction

    // Reporting
    function void fail(string msg);
      errors.push_back($sformatf("cycle %0d: %s", now, msg));
    endfunction

    function void check(bit cond, string msg);
      checks++;
      if (!cond) fail(msg);
    endfunction

    function int key_of(agent_id_t agent, agent_txn_t txn);
      return int'(agent) * 256 + int'(txn);
    endfunction

    function wf_ref_line line_of(line_addr_t line_addr);
      if (!lines.exists(line_addr)) lines[line_addr] = new(line_addr);
      return lines[line_addr];
    endfunction

    function void dir_of(line_addr_t line_addr, output dir_state_e state, output agent_vec_t vec);
      state = DIR_I;
      vec   = '0;
      if (lines.exists(line_addr)) begin
        state = lines[line_addr].state;
        vec   = lines[line_addr].vec;
      end
    endfunction

    function bit line_idle(line_addr_t line_addr);
      if (!lines.exists(line_addr)) return 1'b1;
      return lines[line_addr].idle();
    endfunction

    function line_data_t shadow_of(line_addr_t line_addr);
      if (!mem_shadow.exists(line_addr)) mem_shadow[line_addr] = mem_initial(line_addr);
      return mem_shadow[line_addr];
    endfunction

    // Whether agent may still hold its last state of a line after its Victim was answered
    function bit victim_exempt(int agent, line_addr_t line_addr);
      foreach (vic_acked_agent[i])
      if (vic_acked_agent[i] == agent && vic_acked_line[i] == line_addr) return 1'b1;
      return 1'b0;
    endfunction

    function void victim_exempt_clear(int agent, line_addr_t line_addr);
      for (int i = vic_acked_agent.size() - 1; i >= 0; i--) begin
        if (vic_acked_agent[i] == agent && vic_acked_line[i] == line_addr) begin
          vic_acked_agent.delete(i);
          vic_acked_line.delete(i);
        end
      end
    endfunction

    // Request at the REQ port
    function void on_req(req_msg_t msg);
      wf_ref_txn t;
      wf_ref_line l;
      int key;
      int rcls;
      // An agent may reuse a txn id once it has its final response, while the home still waits
      // for the CompAck or a snoop answer, which name the home txn
      key = key_of(msg.src, msg.txn);
      if (by_key.exists(key)) begin
        if (by_key[key].status == TS_COMMITTED && !by_key[key].owes_requester()) begin
          by_key.delete(key);
        end else begin
          fail($sformatf(
               "agent %0d reuses txn %0d while %s is outstanding",
               msg.src,
               msg.txn,
               by_key[key].name()
               ));
          return;
        end
      end
      t = new(next_id++);
      t.req = msg;
      t.line = line_of_addr(msg.addr);
      t.cls = class_of(msg.opcode);
      rcls = retry_class_of(msg.opcode);
      t.arrive_cycle = now;
      by_key[key] = t;

      // wrong slice, or an opcode its source may not send: consumed and answered with an error.
      // A refused request sent with granted set spends the grant its agent holds for its class.
      if (slice_of(t.line) != slice_id || !opcode_allowed(msg.opcode, msg.src)) begin
        t.status  = TS_REJECTED;
        t.err_due = 1'b1;
        if (slice_of(t.line) != slice_id) err_slice_count++;
        if (!opcode_allowed(msg.opcode, msg.src)) err_proto_count++;
        if (msg.granted && grants_avail[msg.src][rcls] > 0) grants_avail[msg.src][rcls]--;
        return;
      end

      if (msg.granted) begin
        check(grants_avail[msg.src][rcls] > 0, $sformatf(
              "%s is marked granted without a CREDIT_GRANT", t.name()));
        if (grants_avail[msg.src][rcls] > 0) grants_avail[msg.src][rcls]--;
      end
      l = line_of(t.line);
      l.chain.push_back(t);
      outstanding++;
      if (msg.opcode inside {REQ_IO_WRITE, REQ_IO_WRITE_PARTIAL}) t.io_unordered = io_beyond_limit(t);

      // It parks on the eviction, drops its speculative read and reads again from D3. The
      // eviction is over for the model at its last answer, but for the home only once that
      // answer has passed the ingress and any dirty line is held, so a request that arrives
      // within EVICT_TAIL cycles of the last answer or meets the write still owed may do the same.
      if ((l.evict != null || l.wq_data.size() != 0 || l.axi_writes != 0 ||
           (l.evict_end >= 0 && now - l.evict_end <= EVICT_TAIL)) && reads_at_alloc(msg.opcode))
        l.spares.push_back(t);
    endfunction

    // A write eight or more ahead of the agent's oldest write without COMP, or on the place of
    // an ordered write without COMP, breaks the limit of eight. A well-behaved agent never sends
    // one, because it counts its writes until their COMP arrives.
    function bit io_beyond_limit(wf_ref_txn t);
      int a;
      a = int'(t.req.src) - IO_AGENT_BASE;
      if (io_seq_t'(t.req.io_seq - next_comp_seq[a]) >= io_seq_t'(IO_MAX_OUTSTANDING)) return 1'b1;
      foreach (by_key[k]) begin
        if (by_key[k] != t && by_key[k].req.src == t.req.src && !by_key[k].io_unordered &&
            by_key[k].req.opcode inside {REQ_IO_WRITE, REQ_IO_WRITE_PARTIAL} &&
            (by_key[k].status == TS_ARRIVED ||
             (by_key[k].status == TS_COMMITTED && by_key[k].owes_requester())) &&
            by_key[k].req.io_seq[2:0] == t.req.io_seq[2:0])
          return 1'b1;
      end
      return 1'b0;
    endfunction

    // Retry path
    function void on_retry(retry_msg_t msg);
      wf_ref_txn t;
      wf_ref_line l;
      int key;
      string cls_name;
      cls_name = retry_class_name(int'(msg.cls));
      if (msg.opcode == RTY_CREDIT_GRANT) begin
        check(msg.txn == '0, $sformatf("CREDIT_GRANT to agent %0d carries txn %0d", msg.tgt, msg.txn
              ));
        check(retry_wait[msg.tgt][msg.cls] > 0, $sformatf(
              "CREDIT_GRANT to agent %0d class %s, which waits for none", msg.tgt, cls_name));
        if (retry_wait[msg.tgt][msg.cls] > 0) begin
          retry_wait[msg.tgt][msg.cls]--;
          grants_avail[msg.tgt][msg.cls]++;
        end
        return;
      end

      key = key_of(msg.tgt, msg.txn);
      if (!by_key.exists(key) || by_key[key].status != TS_ARRIVED) begin
        fail($sformatf(
             "RETRY_ACK to agent %0d txn %0d, which has no request waiting", msg.tgt, msg.txn));
        return;
      end
      t = by_key[key];
      check(!t.req.granted, $sformatf("%s was retried although it used a granted credit", t.name()
            ));
      check(int'(msg.cls) == retry_class_of(t.req.opcode), $sformatf(
            "RETRY_ACK for %s names class %s", t.name(), cls_name));
      t.status = TS_RETRIED;
      by_key.delete(key);
      l = line_of(t.line);
      foreach (l.chain[i]) begin
        if (l.chain[i] == t) begin
          l.chain.delete(i);
          break;
        end
      end
      outstanding--;
      retry_wait[msg.tgt][retry_class_of(t.req.opcode)]++;
      if (l.idle()) idle_lines.push_back(t.line);
    endfunction

    // Compare one field of a commit
    function void compare_field(ref string diffs, input string field, input bit care,
                                input logic [63:0] expected, input logic [63:0] seen);
      if (!care) return;
      checks++;
      if (expected !== seen)
        diffs = {diffs, $sformatf(" %s=%0h(expected %0h)", field, seen, expected)};
    endfunction

    function string compare_result(dir_expect_t e, dir_result_t r);
      string d;
      d = "";
      compare_field(d, "hit", e.care.hit && sf_variant, 64'(e.value.hit), 64'(r.hit));
      compare_field(d, "prev_state", e.care.prev, 64'(e.value.prev_state), 64'(r.prev_state));
      compare_field(d, "prev_vec", e.care.prev, 64'(e.value.prev_vec), 64'(r.prev_vec));
      compare_field(d, "next_state", e.care.next, 64'(e.value.next_state), 64'(r.next_state));
      compare_field(d, "next_vec", e.care.next, 64'(e.value.next_vec), 64'(r.next_vec));
      compare_field(d, "mem_data", e.care.mem_data, 64'(e.value.mem_data), 64'(r.mem_data));
      compare_field(d, "grant_state", e.care.grant, 64'(e.value.grant_state), 64'(r.grant_state));
      compare_field(d, "ack_cnt", e.care.ack, 64'(e.value.ack_cnt), 64'(r.ack_cnt));
      compare_field(d, "fwd", e.care.fwd, 64'(e.value.fwd), 64'(r.fwd));
      compare_field(d, "fwd_opcode", e.care.fwd && e.value.fwd, 64'(e.value.fwd_opcode),
                    64'(r.fwd_opcode));
      compare_field(d, "fwd_tgt", e.care.fwd && e.value.fwd, 64'(e.value.fwd_tgt), 64'(r.fwd_tgt));
      compare_field(d, "inv_vec", e.care.inv, 64'(e.value.inv_vec), 64'(r.inv_vec));
      compare_field(d, "invwb_vec", e.care.invwb, 64'(e.value.invwb_vec), 64'(r.invwb_vec));
      compare_field(d, "rsp", e.care.rsp, 64'(e.value.rsp), 64'(r.rsp));
      compare_field(d, "rsp_opcode", e.care.rsp && e.value.rsp, 64'(e.value.rsp_opcode),
                    64'(r.rsp_opcode));
      compare_field(d, "data_rsp", e.care.data_rsp, 64'(e.value.data_rsp), 64'(r.data_rsp));
      compare_field(d, "pull", e.care.pull, 64'(e.value.pull), 64'(r.pull));
      compare_field(d, "compack", e.care.compack, 64'(e.value.compack), 64'(r.compack));
      compare_field(d, "mem_write", e.care.mem_write, 64'(e.value.mem_write), 64'(r.mem_write));
      compare_field(d, "holders_unknown", e.care.holders_unknown, 64'(e.value.holders_unknown),
                    64'(r.holders_unknown));
      return d;
    endfunction

    // Reads issued before a request arrived can only belong to requests ahead of it
    function void explain_reads(wf_ref_line l, longint before_cycle, bit final_pass);
      for (int i = 0; i < l.reads.size(); i++) begin
        if (!final_pass && l.reads[i].issue_cycle >= before_cycle) continue;
        for (int s = 0; s < l.spares.size(); s++) begin
          if (l.spares[s].arrive_cycle < l.reads[i].issue_cycle) begin
            l.reads[i].owner = l.spares[s].id;
            l.spares.delete(s);
            break;
          end
        end
        checks++;
        if (l.reads[i].owner < 0) begin
          if (sf_variant)
            fail($sformatf(
                 "memory read of line %h at cycle %0d belongs to no request, or is a second read for one",
                 l.line,
                 l.reads[i].issue_cycle
                 ));
        end
        l.reads.delete(i);
        i--;
      end
    endfunction

    // Uncorrectable directory errors. The first lookup of a set after its entry was corrupted drops
    // that entry and marks the set degraded. From then on a lookup whose line misses, or whose
    // entry was dropped, has its holders unknown, and a lookup that hits a good way is served as
    // usual. In MD the set is a directory-cache set, and a miss is a line the cache does not hold,
    // which the model takes from the commit because it does not follow the cache's replacement.
    function dir_expect_t expect_ue(wf_ref_txn t, wf_ref_line l, dir_result_t r, sf_set_t set,
                                    bit miss, bit excused = 1'b0);
      bit unknown;
      if (ue_line.exists(set)) begin
        ue_lost[ue_line[set]] = 1'b1;
        ue_line.delete(set);
        degraded[set] = 1'b1;
      end
      // the first hit that loses its holders names the line that was in way 0
      if (ue_way0.exists(set)) begin
        degraded[set] = 1'b1;
        if (r.holders_unknown && !miss && !ue_lost.exists(t.line)) begin
          ue_lost[t.line] = 1'b1;
          ue_way0.delete(set);
        end
      end
      unknown = degraded.exists(set) && (miss || ue_lost.exists(t.line));
      if (r.holders_unknown && !unknown && !excused) begin
        if (degraded.exists(set))
          fail($sformatf(
               "%s takes the holders-unknown flow although its line hits a good way of degraded set %0d",
               t.name(), set));
        else
          fail($sformatf(
               "%s takes the holders-unknown flow with no directory error injected", t.name()));
      end
      if (unknown && !r.holders_unknown)
        fail($sformatf(
             "%s misses in degraded set %0d without the holders-unknown flow", t.name(), set));
      if (unknown || r.holders_unknown) return decide_unknown(t.req.opcode, t.req.src);
      return decide(t.req.opcode, t.req.src, l.state, l.vec);
    endfunction

    // Commit point: the directory pipeline's D3 result
    function void on_commit(dir_result_t r);
      wf_ref_txn t;
      wf_ref_line l;
      dir_expect_t e;
      string diffs;
      int key;
      int depth;
      sf_set_t set;
      bit miss;

      key = key_of(r.req_agent, r.req_txn);
      if (!by_key.exists(key) || by_key[key].status != TS_ARRIVED) begin
        fail($sformatf(
             "commit of %s line %h for agent %0d txn %0d, which has no request waiting",
             r.opcode.name(),
             r.line_addr,
             r.req_agent,
             r.req_txn
             ));
        return;
      end
      t = by_key[key];
      check(r.opcode == t.req.opcode && r.line_addr == t.line, $sformatf(
            "commit names %s line %h for %s", r.opcode.name(), r.line_addr, t.name()));
      l = line_of(t.line);

      // chain order inside the VICTIM and COH queues. A granted resend is ordered against the
      // others only by acceptance, so it may pass them or be passed. I/O writes link in io_seq
      // order, so the IO queue order is not kept per line.
      if (t.passed_by != null)
        fail($sformatf("%s committed after %s, a later request of its class on the same line",
                       t.name(), t.passed_by.name()));
      else checks++;
      depth = 0;
      foreach (l.chain[i]) begin
        if (l.chain[i] != t && l.chain[i].status == TS_ARRIVED) depth++;
      end
      foreach (l.chain[i]) begin
        if (l.chain[i] == t) break;
        if (l.chain[i].status != TS_ARRIVED) continue;
        if (l.chain[i].cls == t.cls && t.cls != CLS_IO && !t.req.granted &&
            !l.chain[i].req.granted && l.chain[i].passed_by == null)
          l.chain[i].passed_by = t;
      end

      // one transaction in progress per line
      if (l.active != null)
        fail($sformatf(
             "%s committed while %s still owes%s", t.name(), l.active.name(), l.active.owed()));
      if (l.evict != null)
        fail($sformatf(
             "%s committed while the %s still owes%s", t.name(), l.evict.name(), l.evict.owed()));
      if (by_trk[r.trk_id] != null)
        fail($sformatf(
             "%s committed on home txn %0d, still in use by %s",
             t.name(),
             r.trk_id,
             by_trk[r.trk_id].name()
             ));

      // MD installs at commits only, so a line that has not committed since reset can only find
      // the provisional way of its own lookup, and that way must be taken as a miss.
      if (!sf_variant)
        check(l.commits != 0 || !r.hit, $sformatf(
              "%s hits in the directory cache, but no lookup of line %h has committed", t.name(),
              t.line));
      l.commits++;

      // Expected result from the model's own directory. An injected double-bit error makes the
      // holders of the line that finds it unknown, and every later miss in its set as well.
      // MD also loses the holders of a miss to an injected metadata word, a read error on the
      // state-supplying read, and a failed metadata write.
      set = sf_variant ? sf_set_of(t.line) : sf_set_t'(md_set_of_line(t.line));
      miss = sf_variant ? l.state == DIR_I : !r.hit;
      if (!sf_variant && meta_armed && miss) begin
        meta_armed = 1'b0;
        void'(expect_ue(t, l, r, set, miss, 1'b1));
        e = decide_unknown(t.req.opcode, t.req.src);
      end else if (!sf_variant && miss && meta_bad_lines.exists(t.line)) begin
        meta_bad_lines.delete(t.line);
        void'(expect_ue(t, l, r, set, miss, 1'b1));
        e = decide_unknown(t.req.opcode, t.req.src);
      end else if (!sf_variant && r.holders_unknown && miss && (l.axi_error || md_unknown_any)) begin
        l.axi_error = 1'b0;
        void'(expect_ue(t, l, r, set, miss, 1'b1));
        e = decide_unknown(t.req.opcode, t.req.src);
      end else begin
        e = expect_ue(t, l, r, set, miss);
        // a hit whose own line read is used carries the injected word without effect
        if (meta_armed && !e.value.holders_unknown && reads_at_alloc(t.req.opcode) &&
            e.value.mem_data)
          meta_armed = 1'b0;
      end
      e.value.trk_id = r.trk_id;
      e.value.req_txn = t.req.txn;
      e.value.line_addr = t.line;
      // the atomics unit, not the directory, turns a malformed atomic's data into RSP_ERR
      if (malformed_atomic(t.req)) e.care.data_rsp = 1'b0;
      diffs = compare_result(e, r);
      checks++;
      if (diffs != "")
        fail($sformatf(
             "commit of %s from %s/%b (row %s):%s",
             t.name(),
             l.state.name(),
             l.vec,
             e.row.name(),
             diffs
             ));
      if (e.row == ROW_UNKNOWN) fail($sformatf("no decision row for %s", t.name()));

      // Every commit writes its row, and an armed injection goes into the entry the commit hit
      // or installed, or into way 0 when it did neither. A commit that finds holders unknown
      // installs its line again.
      begin
        bit hit;
        hit = !miss && !ue_lost.exists(t.line);
        if (hit) dir_hits++;
        else dir_misses++;
        ue_lost.delete(t.line);
        if (ue_armed > 0) begin
          ue_armed--;
          if (hit || e.value.next_state != DIR_I) ue_line[set] = t.line;
          else ue_way0[set] = 1'b1;
        end
      end

      // coverage of this commit
      last_row = e.row;
      last_depth = depth;
      last_occupancy = outstanding;
      last_state = l.state;
      last_hit = r.hit;
      row_hits[e.row]++;
      commits++;

      // directory update
      l.state = e.value.next_state;
      l.vec = e.value.next_vec;

      // what the home now owes
      t.exp = e;
      t.trk_id = r.trk_id;
      t.commit_cycle = now;
      t.depth_at_commit = depth;
      t.status = TS_COMMITTED;
      by_trk[r.trk_id] = t;
      l.active = t;
      if (e.value.fwd) begin
        t.snp_due[e.value.fwd_tgt[3:0]]  = 1'b1;
        t.snp_op[e.value.fwd_tgt[3:0]]   = e.value.fwd_opcode;
        t.resp_due[e.value.fwd_tgt[3:0]] = 1'b1;
      end
      for (int a = 0; a < NUM_CACHE_AGENTS; a++) begin
        if (e.value.inv_vec[a]) begin
          t.snp_due[a] = 1'b1;
          t.snp_op[a]  = SNP_INV;
        end
        if (e.value.invwb_vec[a]) begin
          t.snp_due[a]  = 1'b1;
          t.snp_op[a]   = SNP_INV_WB;
          t.resp_due[a] = 1'b1;
        end
      end
      t.dat_due  = e.value.data_rsp;
      if (malformed_atomic(t.req)) begin
        t.dat_due = 1'b0;
        t.err_due = 1'b1;
        err_proto_count++;
      end
      t.ack_due  = e.value.compack;
      t.pull_due = e.value.pull;
      t.wr_due   = e.value.pull;
      if (e.value.rsp) t.rsp_q.push_back(e.value.rsp_opcode);
      t.needs_read = e.value.mem_data || (e.row == ROW_ATOMIC && e.value.invwb_vec == '0) ||
                     (e.value.holders_unknown && e.value.data_rsp);

      // reads issued before this request arrived belong to requests ahead of it
      explain_reads(l, t.arrive_cycle, 1'b0);
      // a speculative read may be dropped, and a transaction that waits for its holders'
      // answers before reading memory reads again
      if (reads_at_alloc(t.req.opcode)) l.spares.push_back(t);
      if (e.value.holders_unknown || (e.row == ROW_ATOMIC && e.value.prev_state == DIR_E))
        l.spares.push_back(t);
      try_complete(t);
    endfunction

    // Eviction: a back-invalidation for a line whose home txn was never committed for it
    function wf_ref_txn start_eviction(snp_msg_t s);
      wf_ref_txn  t;
      wf_ref_line l;
      l = line_of(s.line_addr);
      t = new(next_id++);
      t.evict = 1'b1;
      t.line = s.line_addr;
      t.trk_id = s.home_txn;
      t.status = TS_COMMITTED;
      t.commit_cycle = now;
      t.exp = '0;
      t.exp.row = ROW_EVICT;
      row_hits[ROW_EVICT]++;
      if (l.active != null)
        fail($sformatf(
             "line %h is back-invalidated while %s is in progress", s.line_addr, l.active.name()));
      check(l.state != DIR_I, $sformatf(
            "line %h is back-invalidated but the directory does not hold it", s.line_addr));
      for (int a = 0; a < NUM_CACHE_AGENTS; a++) begin
        if (l.vec[a]) begin
          t.snp_due[a]  = 1'b1;
          t.snp_op[a]   = SNP_INV_WB;
          t.resp_due[a] = 1'b1;
        end
      end
      l.state = DIR_I;
      l.vec = '0;
      l.evict = t;
      by_trk[s.home_txn] = t;
      outstanding++;
      evictions_started++;
      evictions_open++;
      if (evictions_open > evictions_peak) evictions_peak = evictions_open;
      // speculative data of requests for this line may need a second read
      foreach (l.chain[i]) begin
        if (reads_at_alloc(l.chain[i].req.opcode)) l.spares.push_back(l.chain[i]);
      end
      return t;
    endfunction

    // Snoop sent by the home
    function void on_snp(snp_msg_t s);
      wf_ref_txn t;
      int a;
      t = by_trk[s.home_txn];
      if (t == null && s.opcode == SNP_INV_WB && sf_variant) t = start_eviction(s);
      if (t == null) begin
        fail($sformatf(
             "%s to agent %0d for home txn %0d, which has no transaction",
             s.opcode.name(),
             s.tgt,
             s.home_txn
             ));
        return;
      end
      check(s.line_addr == t.line, $sformatf(
            "%s to agent %0d names line %h for %s", s.opcode.name(), s.tgt, s.line_addr, t.name()));
      if (int'(s.tgt) >= NUM_CACHE_AGENTS) begin
        fail($sformatf("%s to I/O agent %0d for %s", s.opcode.name(), s.tgt, t.name()));
        return;
      end
      a = int'(s.tgt);
      checks++;
      if (!t.snp_due[a]) begin
        if (t.snp_sent[a])
          fail($sformatf("second snoop %s to agent %0d for %s", s.opcode.name(), a, t.name()));
        else
          fail($sformatf(
               "%s to agent %0d, which the model does not list for %s", s.opcode.name(), a, t.name()
               ));
        return;
      end
      check(s.opcode == t.snp_op[a], $sformatf(
            "%s to agent %0d for %s, expected %s", s.opcode.name(), a, t.name(), t.snp_op[a].name()
            ));
      if (t.evict) begin
        check(s.req_agent == HOME_ID && s.req_txn == '0 && s.state == GS_I && s.ack_cnt == '0,
              $sformatf(
              "INV_WB to agent %0d for the %s names requester %0d txn %0d %s ack %0d",
              a,
              t.name(),
              s.req_agent,
              s.req_txn,
              s.state.name(),
              s.ack_cnt
              ));
      end else begin
        check(s.req_agent == t.req.src && s.req_txn == t.req.txn, $sformatf(
              "%s to agent %0d names requester %0d txn %0d for %s",
              s.opcode.name(),
              a,
              s.req_agent,
              s.req_txn,
              t.name()
              ));
      end
      if (s.opcode inside {SNP_FWD_SHARED, SNP_FWD_UNIQUE, SNP_FWD_ONCE}) begin
        check(s.state == t.exp.value.grant_state && s.ack_cnt == t.exp.value.ack_cnt, $sformatf(
              "%s to agent %0d grants %s ack %0d for %s, expected %s ack %0d",
              s.opcode.name(),
              a,
              s.state.name(),
              s.ack_cnt,
              t.name(),
              t.exp.value.grant_state.name(),
              t.exp.value.ack_cnt
              ));
        t.grant_sent = 1'b1;
      end
      t.snp_due[a]  = 1'b0;
      t.snp_sent[a] = 1'b1;
      try_complete(t);
    endfunction

    // Response sent by the home
    function void on_rsp_out(rsp_msg_t r);
      wf_ref_txn t;
      int key;
      key = key_of(r.tgt, r.txn);
      if (by_key.exists(key)) begin
        t = by_key[key];
        if (r.opcode == RSP_ERR)
          check(r.home_txn == '0, $sformatf(
                "RSP_ERR for %s carries home txn %0d", t.name(), r.home_txn));
        else if (t.status == TS_COMMITTED)
          check(r.home_txn == t.trk_id, $sformatf(
                "%s for %s carries home txn %0d, expected %0d",
                r.opcode.name(),
                t.name(),
                r.home_txn,
                t.trk_id
                ));
      end
      case (r.opcode)
        RSP_ERR: begin
          if (!by_key.exists(key) || !by_key[key].err_due) begin
            fail($sformatf(
                 "RSP_ERR to agent %0d txn %0d, which has no rejected request", r.tgt, r.txn));
            return;
          end
          t = by_key[key];
          check(r.state == GS_I && r.ack_cnt == '0, $sformatf(
                "RSP_ERR for %s carries state %s ack %0d", t.name(), r.state.name(), r.ack_cnt));
          last_msg_valid = 1'b1;
          last_msg_state = DIR_I;
          last_msg_depth = 0;
          t.err_due = 1'b0;
          // a malformed atomic is answered only once its line, with the word unchanged, is made
          if (t.status == TS_COMMITTED) begin
            check(t.write_made, $sformatf(
                  "RSP_ERR for %s before every holder answered and its data was pulled", t.name()));
            try_complete(t);
            return;
          end
          t.status = TS_DONE;
          t.done_cycle = now;
          by_key.delete(key);
        end

        RSP_DATA_PULL: begin
          if (!by_key.exists(
                  key
              ) || by_key[key].status != TS_COMMITTED || !by_key[key].pull_due) begin
            fail($sformatf("DATA_PULL to agent %0d txn %0d, which has no data to pull", r.tgt, r.txn
                 ));
            return;
          end
          t = by_key[key];
          check(r.state == GS_I && r.ack_cnt == '0, $sformatf(
                "DATA_PULL for %s carries state %s ack %0d", t.name(), r.state.name(), r.ack_cnt));
          t.pull_due = 1'b0;
          try_complete(t);
        end

        RSP_UPG_ACK, RSP_UPG_FAIL, RSP_VIC_ACK, RSP_COMP: begin
          if (!by_key.exists(
                  key
              ) || by_key[key].status != TS_COMMITTED || by_key[key].rsp_q.size() == 0 ||
                  by_key[key].rsp_q[0] != r.opcode) begin
            fail($sformatf(
                 "%s to agent %0d txn %0d, which is not owed one", r.opcode.name(), r.tgt, r.txn));
            return;
          end
          t = by_key[key];
          if (r.opcode inside {RSP_VIC_ACK, RSP_COMP})
            check(!t.wr_due && !t.pull_due, $sformatf(
                  "%s for %s before its data was pulled", r.opcode.name(), t.name()));
          if (r.opcode inside {RSP_UPG_FAIL, RSP_VIC_ACK} && t.exp.value.holders_unknown)
            check(t.all_resp_in(), $sformatf(
                  "%s for %s before every holder answered", r.opcode.name(), t.name()));
          if (r.opcode == RSP_COMP) begin
            check(t.all_resp_in(), $sformatf("COMP for %s before every holder answered", t.name()));
            if (int'(r.tgt) >= IO_AGENT_BASE && int'(r.tgt) < NUM_AGENTS && !t.io_unordered) begin
              check(t.req.io_seq == next_comp_seq[int'(r.tgt)-IO_AGENT_BASE], $sformatf(
                    "COMP for %s with sequence %0d, expected sequence %0d first",
                    t.name(),
                    t.req.io_seq,
                    next_comp_seq[int'(r.tgt)-IO_AGENT_BASE]
                    ));
              next_comp_seq[int'(r.tgt)-IO_AGENT_BASE] = t.req.io_seq + 1'b1;
            end
          end
          if (r.opcode == RSP_UPG_ACK) begin
            check(r.state == GS_E && r.ack_cnt == t.exp.value.ack_cnt, $sformatf(
                  "UPG_ACK for %s grants %s ack %0d, expected GS_E ack %0d",
                  t.name(),
                  r.state.name(),
                  r.ack_cnt,
                  t.exp.value.ack_cnt
                  ));
            t.grant_sent = 1'b1;
          end else begin
            check(r.state == GS_I && r.ack_cnt == '0, $sformatf(
                  "%s for %s carries state %s ack %0d",
                  r.opcode.name(),
                  t.name(),
                  r.state.name(),
                  r.ack_cnt
                  ));
          end
          if (r.opcode == RSP_VIC_ACK) begin
            vic_acked_agent.push_back(int'(r.tgt));
            vic_acked_line.push_back(t.line);
          end
          void'(t.rsp_q.pop_front());
          try_complete(t);
        end

        default: begin
          fail($sformatf("home sent %s to agent %0d", r.opcode.name(), r.tgt));
        end
      endcase
    endfunction

    // Whether a returned read can carry a transaction's data: issued after the request arrived,
    // and after the last snoop answer when the data may only come from memory once the holders
    // have answered
    function bit read_usable(wf_ref_txn t, wf_ref_read rd);
      if (!rd.done || rd.stale || rd.issue_cycle <= t.arrive_cycle) return 1'b0;
      if (t.exp.value.holders_unknown || (t.exp.row == ROW_ATOMIC && t.exp.value.prev_state == DIR_E))
        return t.all_resp_in() && rd.issue_cycle >= t.resp_done_cycle;
      return 1'b1;
    endfunction

    // A read for this request whose data matches what the home sent
    // Lines whose COMP_DATA may carry more poison than the memory read had, because a test
    // injected a parity error into the data buffer beat that holds it
    bit buf_parity_lines[line_addr_t];

    function bit poison_matches(line_addr_t line_addr, logic [1:0] err, logic [1:0] poison);
      if (poison === err) return 1'b1;
      return buf_parity_lines.exists(line_addr) && ((err & ~poison) == '0);
    endfunction

    function wf_ref_read find_read(wf_ref_txn t, dat_line_t d);
      wf_ref_line l;
      l = line_of(t.line);
      if (t.rd != null) return t.rd;
      foreach (l.reads[i]) begin
        if (!read_usable(t, l.reads[i])) continue;
        if (l.reads[i].data !== d.data || !poison_matches(t.line, l.reads[i].err, d.poison)) continue;
        return l.reads[i];
      end
      return null;
    endfunction

    function bit bytes_equal(line_data_t a, line_data_t b, line_be_t mask);
      for (int i = 0; i < LINE_BYTES; i++) if (mask[i] && a[i*8+:8] !== b[i*8+:8]) return 1'b0;
      return 1'b1;
    endfunction

    function void claim_read(wf_ref_txn t, wf_ref_read rd);
      wf_ref_line l;
      l = line_of(t.line);
      t.rd = rd;
      rd.owner = t.id;
      foreach (l.reads[i]) begin
        if (l.reads[i] == rd) begin
          l.reads.delete(i);
          break;
        end
      end
      foreach (l.spares[i]) begin
        if (l.spares[i] == t) begin
          l.spares.delete(i);
          break;
        end
      end
    endfunction

    function int done_reads_after(wf_ref_txn t);
      wf_ref_line l;
      int n;
      l = line_of(t.line);
      n = 0;
      foreach (l.reads[i]) if (l.reads[i].done && l.reads[i].issue_cycle > t.arrive_cycle) n++;
      return n;
    endfunction

    // Data response sent by the home
    function void on_dat_out(dat_line_t d);
      wf_ref_txn t;
      wf_ref_read rd;
      line_data_t old_line;
      line_be_t mask;
      int key;
      if (d.opcode != DAT_COMP_DATA) begin
        fail($sformatf("home sent %s to agent %0d txn %0d", d.opcode.name(), d.tgt, d.txn));
        return;
      end
      key = key_of(d.tgt, d.txn);
      if (!by_key.exists(key) || by_key[key].status != TS_COMMITTED || !by_key[key].dat_due) begin
        fail($sformatf("COMP_DATA to agent %0d txn %0d, which is not owed data", d.tgt, d.txn));
        return;
      end
      t = by_key[key];
      check(d.state == t.exp.value.grant_state && d.ack_cnt == t.exp.value.ack_cnt, $sformatf(
            "COMP_DATA for %s grants %s ack %0d, expected %s ack %0d",
            t.name(),
            d.state.name(),
            d.ack_cnt,
            t.exp.value.grant_state.name(),
            t.exp.value.ack_cnt
            ));
      check(d.be == '1, $sformatf("COMP_DATA for %s has byte enables %h", t.name(), d.be));
      if (t.exp.value.holders_unknown)
        check(t.all_resp_in(), $sformatf("COMP_DATA for %s before every holder answered", t.name()
              ));
      check(d.home_txn == t.trk_id, $sformatf(
            "COMP_DATA for %s carries home txn %0d, expected %0d", t.name(), d.home_txn, t.trk_id));

      if (t.exp.row == ROW_ATOMIC) begin
        // the old value at its word position, once every holder answered and the result exists
        mask = word_mask(t.req.addr);
        checks++;
        if (!t.write_made)
          fail($sformatf(
               "COMP_DATA for %s before its holders answered and its result was made", t.name()));
        else begin
          old_line = t.have_dirty ? t.dirty_data : t.rd.data;
          if (!bytes_equal(old_line, d.data, mask))
            fail($sformatf(
                 "COMP_DATA for %s returns %h, old value %h",
                 t.name(),
                 d.data[t.req.addr[5:3]*64+:64],
                 old_line[t.req.addr[5:3]*64+:64]
                 ));
        end
      end else if (t.exp.value.holders_unknown && t.have_dirty) begin
        check(d.data == t.dirty_data, $sformatf(
              "COMP_DATA for %s is not the written-back line", t.name()));
        // poison travels per beat from the holder's answer
        check(d.poison === t.dirty_poison, $sformatf(
              "COMP_DATA for %s has poison %b, the holder's answer had %b",
              t.name(),
              d.poison,
              t.dirty_poison
              ));
      end else if (t.needs_read) begin
        rd = find_read(t, d);
        checks++;
        if (rd == null) begin
          if (t.rd == null && done_reads_after(t) == 0)
            fail($sformatf("COMP_DATA for %s sent before any memory read for it returned", t.name()
                 ));
          else
            fail($sformatf(
                 "COMP_DATA for %s (%h poison %b) matches no memory read of the line",
                 t.name(),
                 d.data,
                 d.poison
                 ));
        end else begin
          if (t.rd == null) claim_read(t, rd);
          check(rd.data === d.data && poison_matches(t.line, rd.err, d.poison), $sformatf(
                "COMP_DATA for %s carries %h poison %b, memory returned %h error %b",
                t.name(),
                d.data,
                d.poison,
                rd.data,
                rd.err
                ));
        end
      end
      t.dat_due = 1'b0;
      t.grant_sent = 1'b1;
      try_complete(t);
    endfunction

    // Response from an agent to the home
    function void on_rsp_in(rsp_msg_t r);
      wf_ref_txn t;
      int key;
      int a;
      case (r.opcode)
        RSP_COMP_ACK: begin
          if (compack_home_txn) t = by_trk[r.txn[TRK_ID_W-1:0]];
          else begin
            key = key_of(r.src, r.txn);
            t   = by_key.exists(key) ? by_key[key] : null;
          end
          if (t == null || t.evict || !t.ack_due || t.req.src != r.src) begin
            key = key_of(r.src, r.txn);
            if (compack_home_txn && by_key.exists(key) && by_key[key].ack_due)
              stray($sformatf(
                    "COMP_ACK from agent %0d txn %0d names the agent's own txn, expected home txn %0d",
                    r.src,
                    r.txn,
                    by_key[key].trk_id
                    ));
            else
              stray($sformatf("COMP_ACK from agent %0d txn %0d, which is not expected", r.src, r.txn
                    ));
            return;
          end
          check(t.grant_sent, $sformatf("COMP_ACK for %s before the home granted anything", t.name()
                ));
          t.ack_due = 1'b0;
          try_complete(t);
        end

        RSP_SNP_RESP: begin
          t = by_trk[r.txn[TRK_ID_W-1:0]];
          a = int'(r.src);
          if (t == null || a >= NUM_CACHE_AGENTS || !t.resp_due[a] || !t.snp_sent[a]) begin
            stray($sformatf(
                  "SNP_RESP from agent %0d for home txn %0d, which is not expected", r.src, r.txn));
            return;
          end
          checks++;
          t.resp_due[a] = 1'b0;
          if (t.all_resp_in()) t.resp_done_cycle = now;
          make_writes(t);
          try_complete(t);
        end

        default: begin
          stray($sformatf("%s from agent %0d reached the home", r.opcode.name(), r.src));
        end
      endcase
    endfunction

    // Data from an agent to the home
    function void on_dat_in(dat_line_t d);
      wf_ref_txn t;
      int a;
      t = by_trk[d.txn[TRK_ID_W-1:0]];
      a = int'(d.src);
      case (d.opcode)
        DAT_SNP_RESP_DATA: begin
          if (t == null || a >= NUM_CACHE_AGENTS || !t.resp_due[a] || !t.snp_sent[a] ||
              !(t.snp_op[a] inside {SNP_FWD_SHARED, SNP_INV_WB})) begin
            stray(
                $sformatf(
                "SNP_RESP_DATA from agent %0d for home txn %0d, which is not expected", d.src, d.txn
                ));
            return;
          end
          checks++;
          t.resp_due[a] = 1'b0;
          if (t.all_resp_in()) t.resp_done_cycle = now;
          t.have_dirty = 1'b1;
          t.dirty_data = d.data;
          t.dirty_poison = d.poison;
          mark_reads_stale(t.line);
          // the line goes to memory as it is, or as the base of a merge
          if (t.evict || t.exp.row == ROW_RS_FWD || (t.exp.value.holders_unknown &&
                                                     t.exp.row != ROW_ATOMIC && t.exp.row != ROW_IOWR))
            queue_write(t, d.data, '1, d.poison);
          make_writes(t);
          try_complete(t);
        end

        DAT_WR_DATA: begin
          if (t == null || t.evict || !t.wr_due || t.pull_due || t.req.src != d.src) begin
            stray($sformatf(
                  "WR_DATA from agent %0d for home txn %0d, which is not expected", d.src, d.txn));
            return;
          end
          checks++;
          t.wr_due  = 1'b0;
          t.have_wr = 1'b1;
          t.wr_data = d.data;
          t.wr_be   = d.be;
          t.wr_poison = d.poison;
          t.be_error_beat = io_be_beat;
          io_be_beat = -1;
          if (t.exp.row == ROW_VIC_OWNER) mark_reads_stale(t.line);
          make_writes(t);
          try_complete(t);
        end

        default: begin
          stray($sformatf("%s from agent %0d reached the home", d.opcode.name(), d.src));
        end
      endcase
    endfunction

    // Dirty data for a line reached the home: reads already presented may return the line as
    // it was before, so no later transaction may use them
    function void mark_reads_stale(line_addr_t line_addr);
      wf_ref_line l;
      l = line_of(line_addr);
      foreach (l.reads[i]) l.reads[i].stale = 1'b1;
    endfunction

    function void stray(string msg);
      checks++;
      if (!allow_stray_inbound) fail(msg);
    endfunction

    // A read presented before a write was owed returns the line from before that write, so no
    // later transaction may use it. The writer has claimed its own read by now.
    function void queue_write(wf_ref_txn t, line_data_t data, line_be_t mask,
                              logic [BEATS-1:0] poison);
      wf_ref_line l;
      l = line_of(t.line);
      void'(shadow_of(t.line));
      mark_reads_stale(t.line);
      l.wq_data.push_back(data);
      l.wq_mask.push_back(mask);
      l.wq_poison.push_back(poison);
    endfunction

    // Poison of data buffer beats after a write with these byte enables: set by a poisoned beat
    // that enables a byte, cleared by a clean beat that enables all of them, else kept
    function logic [BEATS-1:0] poison_after(logic [BEATS-1:0] old_poison, line_be_t mask,
                                            logic [BEATS-1:0] poison);
      logic [BEATS-1:0] after;
      for (int b = 0; b < BEATS; b++) begin
        if (poison[b] && mask[b*BE_W+:BE_W] != '0) after[b] = 1'b1;
        else if (!poison[b] && mask[b*BE_W+:BE_W] == '1) after[b] = 1'b0;
        else after[b] = old_poison[b];
      end
      return after;
    endfunction

    // Memory writes that need both the pulled data and every holder's answer
    function void make_writes(wf_ref_txn t);
      line_data_t base;
      line_data_t result;
      line_be_t mask;
      logic [63:0] old_word;
      logic [63:0] new_word;
      logic [BEATS-1:0] base_poison;
      int w;
      wf_ref_read rd;
      if (t.write_made || t.evict) return;
      if (!t.have_wr || !t.all_resp_in()) return;
      case (t.exp.row)
        ROW_VIC_OWNER: begin
          queue_write(t, t.wr_data, '1, poison_after('0, t.wr_be, t.wr_poison));
          t.write_made = 1'b1;
        end
        ROW_IOWR: begin
          // the owner's answer and the write data meet in one slot in either order, and both
          // orders leave the same poison
          base_poison = t.have_dirty ? t.dirty_poison : '0;
          if (t.req.opcode == REQ_IO_WRITE)
            queue_write(t, t.wr_data, '1, poison_after(base_poison, t.wr_be, t.wr_poison));
          else if (t.have_dirty)
            queue_write(t, merge_bytes(t.dirty_data, t.wr_data, t.wr_be), '1,
                        poison_after(base_poison, t.wr_be, t.wr_poison));
          else if (t.be_error_beat >= 0) begin
            // the enables go out as read, with byte 0 of the bad beat inverted, and both beats
            // poisoned
            mask = t.wr_be;
            mask[t.be_error_beat*BE_W] = !mask[t.be_error_beat*BE_W];
            queue_write(t, t.wr_data, mask, '1);
          end else queue_write(t, t.wr_data, t.wr_be, poison_after('0, t.wr_be, t.wr_poison));
          t.write_made = 1'b1;
        end
        ROW_ATOMIC: begin
          base_poison = t.dirty_poison;
          if (t.have_dirty) base = t.dirty_data;
          else begin
            rd = t.rd;
            if (rd == null) rd = first_done_read(t);
            if (rd == null) return;
            if (t.rd == null) claim_read(t, rd);
            base = rd.data;
            base_poison = rd.err;
          end
          w = int'(t.req.addr[5:3]);
          old_word = base[w*64+:64];
          new_word = malformed_atomic(t.req) ? old_word :
              atomic_result(t.req.atomic_op, old_word, t.wr_data[63:0], t.wr_data[127:64]);
          result = base;
          result[w*64+:64] = new_word;
          // the result word is a clean partial write, so the beats keep the old line's poison
          queue_write(t, result, '1, base_poison);
          t.write_made = 1'b1;
        end
        default: ;
      endcase
    endfunction

    function wf_ref_read first_done_read(wf_ref_txn t);
      wf_ref_line l;
      l = line_of(t.line);
      foreach (l.reads[i]) if (read_usable(t, l.reads[i])) return l.reads[i];
      return null;
    endfunction

    // Completion: every owed message has been seen
    function void try_complete(wf_ref_txn t);
      wf_ref_line l;
      last_msg_valid = 1'b1;
      last_msg_state = t.exp.value.prev_state;
      last_msg_depth = t.depth_at_commit;
      if (t.status != TS_COMMITTED) return;
      if (!t.all_resp_in()) return;
      if (t.dat_due || t.ack_due || t.pull_due || t.wr_due || t.err_due || t.rsp_q.size() != 0)
        return;
      t.status = TS_DONE;
      t.done_cycle = now;
      l = line_of(t.line);
      by_trk[t.trk_id] = null;
      if (t.evict) begin
        l.evict = null;
        l.evict_end = now;
        evictions_open--;
      end else begin
        if (by_key.exists(
                key_of(t.req.src, t.req.txn)
            ) && by_key[key_of(
                t.req.src, t.req.txn
            )] == t)
          by_key.delete(key_of(t.req.src, t.req.txn));
        if (l.active == t) l.active = null;
        foreach (l.chain[i]) begin
          if (l.chain[i] == t) begin
            l.chain.delete(i);
            break;
          end
        end
      end
      outstanding--;
      if (l.idle()) idle_lines.push_back(t.line);
    endfunction

    // AXI read presented for a line; returns the record the R beats fill in
    function wf_ref_read on_axi_ar(line_addr_t line_addr);
      wf_ref_read rd;
      wf_ref_line l;
      l  = line_of(line_addr);
      rd = new(line_addr, now);
      // AXI orders neither channel against the other, so a read presented while a write of its
      // line is outstanding may return either contents, and no transaction may use it
      if (l.axi_writes != 0 || l.wq_data.size() != 0) rd.stale = 1'b1;
      l.reads.push_back(rd);
      return rd;
    endfunction

    // AXI read data of both beats: err is the poison of each beat, resp_error an error response
    function void on_axi_r(wf_ref_read rd, line_data_t data, logic [BEATS-1:0] err,
                           bit resp_error = 1'b0);
      wf_ref_line l;
      l = line_of(rd.line);
      rd.done = 1'b1;
      rd.data = data;
      rd.err = err;
      if (resp_error) l.axi_error = 1'b1;
      if (err == '0 && mem_unknown.exists(rd.line)) begin
        mem_shadow[rd.line] = data;
        mem_unknown.delete(rd.line);
      end

      // an atomic waiting for its old line
      if (l.active != null) make_writes(l.active);
    endfunction

    // AXI write, data and strobes of both beats; combining may have merged a prefix of the
    // writes owed to the line
    function void on_axi_write(line_addr_t line_addr, line_data_t data, line_be_t strb);
      wf_ref_line l;
      line_data_t merged;
      line_be_t mask;
      line_data_t shadow;
      bit known;
      int matched;
      int shortest;
      logic [BEATS-1:0] poison;
      logic [BEATS-1:0] shortest_poison;
      l = line_of(line_addr);
      known = !mem_unknown.exists(line_addr);
      shadow = shadow_of(line_addr);
      merged = shadow;
      mask = '0;
      matched = -1;
      shortest = -1;
      for (int k = 0; k < l.wq_data.size(); k++) begin
        merged = merge_bytes(merged, l.wq_data[k], l.wq_mask[k]);
        mask |= l.wq_mask[k];
        if (strb == mask && bytes_equal(merged, data, mask)) begin
          matched = k;
          if (shortest < 0) shortest = k;
        end
      end
      checks++;
      if (matched < 0 && l.wq_data.size() == 0 && l.same_data_credit > 0 && known && bytes_equal(
              shadow, data, strb
          )) begin
        l.same_data_credit--;
        l.wuser_expected.push_back('x);
      end else if (matched < 0) begin
        l.wuser_expected.push_back('x);
        if (l.wq_data.size() == 0)
          fail($sformatf(
               "memory write of line %h (strobes %h) with no dirty data owed to it", line_addr, strb
               ));
        else begin
          fail($sformatf(
               "memory write of line %h carries %h strobes %h, expected %h strobes %h",
               line_addr,
               data,
               strb,
               merge_bytes(
                   shadow, l.wq_data[0], l.wq_mask[0]
               ),
               l.wq_mask[0]
               ));
          // take it as the oldest write gone wrong, so one fault is reported once
          void'(l.wq_data.pop_front());
          void'(l.wq_mask.pop_front());
          void'(l.wq_poison.pop_front());
        end
      end else begin
        // combined writes: each newer one over the slot of the oldest
        l.same_data_credit += matched - shortest;
        // When equal data leaves the combined prefix open, its poison must not depend on it.
        poison = '0;
        shortest_poison = '0;
        for (int k = 0; k <= matched; k++) begin
          poison = poison_after(poison, l.wq_mask[0], l.wq_poison[0]);
          if (k == shortest) shortest_poison = poison;
          void'(l.wq_data.pop_front());
          void'(l.wq_mask.pop_front());
          void'(l.wq_poison.pop_front());
        end
        l.wuser_expected.push_back(poison === shortest_poison ? poison : 'x);
      end
      // the write that takes an injected byte-enable copy error goes out poisoned
      if (wq_be_lines.exists(line_addr)) begin
        void'(l.wuser_expected.pop_back());
        l.wuser_expected.push_back('1);
        wq_be_lines.delete(line_addr);
      end
      mem_shadow[line_addr] = merge_bytes(shadow, data, strb);
      match_wuser(l);
    endfunction

    // WUSER poison of the beats of an AXI line write, as the memory took them
    function void on_axi_wuser(line_addr_t line_addr, logic [BEATS-1:0] poison);
      wf_ref_line l;
      l = line_of(line_addr);
      l.wuser_seen.push_back(poison);
      match_wuser(l);
    endfunction

    function void match_wuser(wf_ref_line l);
      logic [BEATS-1:0] expected;
      logic [BEATS-1:0] seen;
      while (l.wuser_expected.size() != 0 && l.wuser_seen.size() != 0) begin
        expected = l.wuser_expected.pop_front();
        seen = l.wuser_seen.pop_front();
        if ($isunknown(expected)) continue;
        check(seen === expected, $sformatf(
              "memory write of line %h has WUSER poison %b on its beats, expected %b",
              l.line,
              seen,
              expected
              ));
      end
    endfunction

    // AXI write address accepted: one write per line on AXI at a time
    function void on_axi_aw(line_addr_t line_addr);
      wf_ref_line l;
      l = line_of(line_addr);
      check(l.axi_writes == 0, $sformatf(
            "second write of line %h while one is outstanding on AXI", line_addr));
      l.axi_writes++;
    endfunction

    function void on_axi_b(line_addr_t line_addr, bit resp_error = 1'b0);
      wf_ref_line l;
      l = line_of(line_addr);
      if (resp_error) l.axi_error = 1'b1;
      check(l.axi_writes > 0, $sformatf(
            "write response for line %h with no write outstanding", line_addr));
      if (l.axi_writes > 0) l.axi_writes--;
    endfunction

    // End of test: nothing outstanding, nothing owed to memory, every retry granted
    function void final_check();
      foreach (by_key[k]) begin
        checks++;
        fail($sformatf("%s never completed, still owes%s", by_key[k].name(), by_key[k].owed()));
      end
      for (int i = 0; i < TRK_ENTRIES; i++) begin
        if (by_trk[i] == null) continue;
        if (by_key.exists(
                key_of(by_trk[i].req.src, by_trk[i].req.txn)
            ) && by_key[key_of(
                by_trk[i].req.src, by_trk[i].req.txn
            )] == by_trk[i] && !by_trk[i].evict)
          continue;
        checks++;
        fail($sformatf("%s never completed, still owes%s", by_trk[i].name(), by_trk[i].owed()));
      end
      foreach (lines[l]) begin
        explain_reads(lines[l], 0, 1'b1);
        checks++;
        if (lines[l].wq_data.size() != 0)
          fail($sformatf(
               "line %h: %0d dirty writes never reached memory", l, lines[l].wq_data.size()));
        if (lines[l].axi_writes != 0) fail($sformatf("line %h: write response never came", l));
        if (lines[l].wuser_seen.size() != 0)
          fail($sformatf("line %h: %0d memory writes the model did not see", l,
                         lines[l].wuser_seen.size()));
      end
      for (int a = 0; a < NUM_AGENTS; a++) begin
        for (int c = 0; c < NUM_RETRY_CLS; c++) begin
          checks++;
          if (retry_wait[a][c] != 0)
            fail($sformatf(
                 "agent %0d class %s was retried %0d times without a CREDIT_GRANT",
                 a,
                 retry_class_name(c),
                 retry_wait[a][c]
                 ));
        end
      end
    endfunction

  endclass

endpackage

/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
