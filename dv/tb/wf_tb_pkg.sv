// Shared testbench definitions
package wf_tb_pkg;
  import wf_pkg::*;

  typedef logic [8*LINE_BYTES-1:0] line_data_t;

  // Retry classes: the request classes and I/O reads
  localparam int NUM_RETRY_CLS = 4;

  // Pass and fail bookkeeping
  int tb_error_count = 0;
  int tb_check_count = 0;
  string tb_first_error = "";

  function automatic void tb_error(string msg);
    tb_error_count++;
    if (tb_first_error == "") tb_first_error = msg;
    $display("[%0t] TB_ERROR %s", $time, msg);
  endfunction

  function automatic void tb_note_check();
    tb_check_count++;
  endfunction

  function automatic void tb_check(bit cond, string msg);
    tb_check_count++;
    if (!cond) tb_error(msg);
  endfunction

  // Test dispatch. tb_top names the test and raises tb_test_started once the slice takes
  // requests. Every test module waits for that in an initial block of its own, and the one that
  // owns the name runs it and calls tb_test_end. Each module is then its own process, so the
  // C++ compiler sees several small coroutines instead of one that holds every test.
  string tb_test_name = "";
  bit tb_test_started = 0;
  int tb_test_owners = 0;
  bit tb_test_ended = 0;
  string tb_test_reason = "";

  function automatic void tb_test_end(string reason);
    tb_test_reason = reason;
    tb_test_ended  = 1;
  endfunction

  // Knobs, read from plusargs by tb_top
  int knob_seed = 1;
  int knob_watchdog = 20000;
  int knob_max_cycles = 2000000;
  int knob_verbose = 0;
  int knob_slice = 3;
  // The second cycle out of reset, when RREADY rises, is checked by the tests about reset
  int knob_chk_reset_edge = 0;
  int tb_variant_md = 0;

  // request types the slice builds today
  int knob_en_upgrade = 0;
  int knob_en_victim = 0;
  int knob_en_atomic = 0;
  int knob_en_io = 0;

  // fabric
  int knob_fab_delay_min = 1;
  int knob_fab_delay_max = 6;
  int knob_fab_reorder = 1;
  int knob_fab_idle_pct = 0;
  int knob_fab_snp_depth = 16;
  int knob_fab_rsp_depth = 16;
  int knob_fab_dat_depth = 16;
  int knob_fab_crd_start = 0;
  int knob_fab_crd_ret_max = 0;
  int knob_fab_retry_ready_pct = 100;
  int knob_fab_hold_chan = -1;
  int knob_fab_hold_start = 0;
  int knob_fab_hold_len = 0;
  // REQ and retry-path hops of their own (a maximum of -1 takes the delays above), and extra
  // cycles of 0 to knob_fab_resend_max between a grant and the resend of its request
  int knob_fab_req_delay_min = 0;
  int knob_fab_req_delay_max = -1;
  int knob_fab_retry_delay_min = 0;
  int knob_fab_retry_delay_max = -1;
  int knob_fab_resend_max = 0;
  // Order in which the fabric spends REQ credits (fab_req_order)
  localparam int FAB_ORDER_ROUND_ROBIN = 0;
  localparam int FAB_ORDER_OLDEST = 1;
  localparam int FAB_ORDER_RESENDS = 2;
  int knob_fab_req_order = FAB_ORDER_ROUND_ROBIN;

  // AXI memory
  int knob_axi_lat_min = 4;
  int knob_axi_lat_max = 40;
  int knob_axi_fixed_lat = 0;
  // B this many cycles after a write's last W beat (0: half the read latency)
  int knob_axi_b_lat = 0;
  int knob_axi_arready_pct = 100;
  int knob_axi_awready_pct = 100;
  int knob_axi_wready_pct = 100;
  int knob_axi_rvalid_pct = 100;
  int knob_axi_bvalid_pct = 100;
  int knob_axi_rerr_pct = 0;
  int knob_axi_berr_pct = 0;
  int knob_mem_init = 0;

  // random traffic
  int knob_rnd_reqs = 0;
  int knob_rnd_lines = 16;
  int knob_rnd_ru_pct = 40;
  int knob_rnd_store_pct = 0;
  int knob_rnd_max_out = 4;
  // count only reads against knob_rnd_max_out, not the agent's Victims in flight
  int knob_rnd_out_reads = 0;
  int knob_rnd_gap_max = 8;
  int knob_rnd_evict_pct = 0;
  int knob_rnd_agents = NUM_CACHE_AGENTS;
  int knob_rnd_fresh = 0;
  int knob_rnd_upgrade_pct = 50;
  int knob_rnd_atomic_pct = 0;
  int knob_rnd_io_reqs = 0;
  // lines spread over this many sets, many per set, so the directory must evict (0: one per set)
  int knob_rnd_sets = 0;
  // an agent that caches this many lines evicts one before its next random request (0: never)
  int knob_rnd_capacity = 0;
  // share of random requests that pick a line the agent already caches, so that Upgrades, stores
  // and Victims still happen in working sets much larger than the caches
  int knob_rnd_reuse_pct = 0;
  // extra fabric delay of every SNP_RESP and SNP_RESP_DATA, to keep evictions in flight
  int knob_fab_snp_resp_delay = 0;
  // MD: lines spread over this many directory-cache sets, many per set, so entries are written back
  int knob_rnd_md_sets = 0;

  // Cycle count: at a posedge, sampled DUT outputs belong to cycle tb_cycle
  // and values driven with a nonblocking assignment appear in tb_cycle + 1.
  longint tb_cycle = 0;
  longint tb_last_progress = 0;
  int tb_completions = 0;

  // Golden memory and agent mirrors
  line_data_t golden_mem[line_addr_t];
  grant_state_e agent_state[NUM_CACHE_AGENTS][line_addr_t];
  line_data_t agent_data[NUM_CACHE_AGENTS][line_addr_t];

  // Victim buffers: a line leaves the cache when its Victim is sent and stays here until VIC_ACK
  grant_state_e victim_state[NUM_CACHE_AGENTS][line_addr_t];
  line_data_t victim_data[NUM_CACHE_AGENTS][line_addr_t];

  // AXI memory contents, shared so reset can resynchronize golden_mem
  line_data_t mem_store[line_addr_t];
  logic [META_W-1:0] meta_store[line_addr_t];

  function automatic line_data_t init_line_value(line_addr_t line_addr);
    line_data_t value;
    logic [63:0] word;
    for (int w = 0; w < 8; w++) begin
      word = {line_addr[31:0], 8'(w), 24'h5a5a00};
      if (knob_mem_init != 0) begin
        word = word ^ (64'h9e37_79b9_7f4a_7c15 * (64'(knob_seed) + 64'(line_addr) * 8 + w + 1));
        word = word ^ (word >> 29);
      end
      value[w*64+:64] = word;
    end
    return value;
  endfunction

  function automatic line_data_t golden_read(line_addr_t line_addr);
    if (golden_mem.exists(line_addr)) return golden_mem[line_addr];
    return init_line_value(line_addr);
  endfunction

  function automatic line_data_t mem_read(line_addr_t line_addr);
    if (mem_store.exists(line_addr)) return mem_store[line_addr];
    return init_line_value(line_addr);
  endfunction

  function automatic grant_state_e state_of(int agent, line_addr_t line_addr);
    if (agent_state[agent].exists(line_addr)) return agent_state[agent][line_addr];
    return GS_I;
  endfunction

  // The copy snoops are served from: the cache, or the victim buffer while a Victim is out
  function automatic grant_state_e copy_of(int agent, line_addr_t line_addr);
    if (agent_state[agent].exists(line_addr)) return agent_state[agent][line_addr];
    if (victim_state[agent].exists(line_addr)) return victim_state[agent][line_addr];
    return GS_I;
  endfunction

  // One writer or many readers among the cached copies. A victim buffer copy can be neither read
  // nor written by its agent, so it is left to the directory coverage check.
  function automatic void check_swmr(line_addr_t line_addr);
    int owners;
    int sharers;
    owners  = 0;
    sharers = 0;
    for (int a = 0; a < NUM_CACHE_AGENTS; a++) begin
      case (state_of(
          a, line_addr
      ))
        GS_E, GS_M: owners++;
        GS_S: sharers++;
        default: ;
      endcase
    end
    tb_check(owners <= 1 && !(owners == 1 && sharers > 0), $sformatf(
             "swmr: line %h has %0d owners and %0d sharers", line_addr, owners, sharers));
  endfunction

  function automatic void set_agent_state(int agent, line_addr_t line_addr, grant_state_e state,
                                          line_data_t data);
    if (state == GS_I) begin
      agent_state[agent].delete(line_addr);
      agent_data[agent].delete(line_addr);
    end else begin
      agent_state[agent][line_addr] = state;
      agent_data[agent][line_addr]  = data;
    end
    check_swmr(line_addr);
  endfunction

  // Addresses. The slice folds each set index's upper three-bit groups into its bank bits, in
  // both variants, and the fold is its own inverse.
  function automatic logic [10:0] unfold_set(logic [10:0] set);
    return {set[10:3], set[2:0] ^ set[5:3] ^ set[8:6] ^ {1'b0, set[10:9]}};
  endfunction

  function automatic logic [8:0] unfold_md_set(logic [8:0] set);
    return {set[8:3], set[2:0] ^ set[5:3] ^ set[8:6]};
  endfunction

  function automatic line_addr_t make_line(int set, int tag, int slice = -1);
    addr_t pa;
    logic [10:0] tag_low;
    if (slice < 0) slice = knob_slice;
    pa = '0;
    tag_low = 11'(tag);
    pa[9:6] = 4'(slice);
    pa[31:21] = tag_low;
    pa[20:10] = unfold_set(11'(set)) ^ tag_low;
    pa[47:32] = 16'(tag >> 11);
    return pa[ADDR_W-1:LINE_OFS_W];
  endfunction

  // Line k of MD directory-cache set `set`. The set folds line address bits 12:4 with 21:13, and
  // then its bank bits; the tests use it only to aim their stimulus.
  function automatic line_addr_t make_md_line(int set, int k, int slice = -1);
    line_addr_t line_addr;
    if (slice < 0) slice = knob_slice;
    line_addr = '0;
    line_addr[3:0] = 4'(slice);
    line_addr[21:13] = 9'(k);
    line_addr[12:4] = unfold_md_set(9'(set)) ^ 9'(k);
    line_addr[41:22] = 20'h2_0000 + 20'(k >> 9);
    return line_addr;
  endfunction

  function automatic int md_set_of_line(line_addr_t line_addr);
    return int'(unfold_md_set(line_addr[12:4] ^ line_addr[21:13]));
  endfunction

  // Line n of a random working set: one line per set, or knob_rnd_sets sets of many lines each
  function automatic line_addr_t random_line(int n);
    if (knob_rnd_md_sets != 0) return make_md_line((n % knob_rnd_md_sets) * 61 + 9, n / knob_rnd_md_sets);
    if (knob_rnd_sets == 0) return make_line(n * 5, 3);
    return make_line((n % knob_rnd_sets) * 37 + 600, 3 + n / knob_rnd_sets);
  endfunction

  function automatic req_class_e class_of(req_opcode_e opcode);
    case (opcode)
      REQ_VICTIM_CLEAN, REQ_VICTIM_DIRTY: return CLS_VICTIM;
      REQ_IO_READ, REQ_IO_WRITE, REQ_IO_WRITE_PARTIAL: return CLS_IO;
      default: return CLS_COH;
    endcase
  endfunction

  // A test can have an agent spend its next grants on requests the home must refuse or answer
  // with RSP_ERR, and resend the retried request it took the grant for without it. A read of
  // another slice and a malformed atomic spend the grant. A request with an opcode of another
  // class, which the agent may not send, goes out with granted set as well, but the agent holds
  // no grant of that class, so it spends nothing and the retried request takes the grant.
  typedef enum int {
    BAD_OTHER_SLICE = 0,
    BAD_ATOMIC_OP = 1,
    BAD_ATOMIC_ALIGN = 2,
    BAD_OPCODE = 3
  } bad_kind_e;
  localparam int NUM_BAD_KINDS = 4;

  int grant_redirects[NUM_AGENTS];
  int bad_sent[NUM_AGENTS][NUM_BAD_KINDS];

  function automatic bit atomic_malformed(req_msg_t msg);
    return msg.opcode == REQ_ATOMIC && (msg.atomic_op == 3'd7 || msg.addr[2:0] != 3'd0);
  endfunction

  // Fabric messages
  typedef enum int {
    CH_REQ   = 0,
    CH_RSP   = 1,
    CH_DAT   = 2,
    CH_SNP   = 3,
    CH_RETRY = 4
  } tb_chan_e;
  localparam int NUM_CH = 5;

  typedef struct {
    tb_chan_e   ch;
    req_msg_t   req;
    snp_msg_t   snp;
    rsp_msg_t   rsp;
    dat_msg_t   dat;
    retry_msg_t retry;
  } tb_msg_t;

  tb_msg_t agent_to_fab_q[NUM_AGENTS][$];
  tb_msg_t fab_to_agent_q[NUM_AGENTS][$];
  int fab_inflight = 0;

  // One-shot extra delay for an agent's next message on a channel
  int fab_hold_next[NUM_AGENTS][NUM_CH];
  // The same for the next RSP or DAT message the home sends to an agent
  int fab_hold_to[NUM_AGENTS][NUM_CH];

  function automatic void agent_send(int agent, tb_msg_t msg);
    agent_to_fab_q[agent].push_back(msg);
  endfunction

  function automatic tb_msg_t msg_req(req_msg_t req);
    tb_msg_t m;
    m.ch  = CH_REQ;
    m.req = req;
    return m;
  endfunction

  function automatic tb_msg_t msg_rsp(rsp_msg_t rsp);
    tb_msg_t m;
    m.ch  = CH_RSP;
    m.rsp = rsp;
    return m;
  endfunction

  function automatic tb_msg_t msg_dat(dat_msg_t dat);
    tb_msg_t m;
    m.ch  = CH_DAT;
    m.dat = dat;
    return m;
  endfunction

  // COMP_ACK names the home transaction of its grant, carried on RSP and DAT
  localparam bit MSG_HOME_TXN = 1'b1;
  int knob_compack_home_txn = 1;

  function automatic trk_id_t rsp_home_txn(rsp_msg_t r);
    return r.home_txn;
  endfunction

  function automatic rsp_msg_t rsp_with_home_txn(rsp_msg_t r, trk_id_t home_txn);
    r.home_txn = home_txn;
    return r;
  endfunction

  function automatic trk_id_t dat_home_txn(dat_msg_t d);
    return d.home_txn;
  endfunction

  function automatic dat_msg_t dat_with_home_txn(dat_msg_t d, trk_id_t home_txn);
    d.home_txn = home_txn;
    return d;
  endfunction

  // Reset as the slice sees it: it leaves reset on the second clock edge after
  // rst_n rises. At a posedge, tb_rst_edges < 2 means the cycle just sampled was
  // still in reset, and tb_rst_edges >= 1 means what is driven now lands in the
  // first cycle out of reset or later.
  int tb_rst_edges = 0;

  function automatic bit dut_was_in_reset();
    return tb_rst_edges < 2;
  endfunction

  function automatic bit dut_may_take();
    return tb_rst_edges >= 1;
  endfunction

  // Test commands to agents
  typedef enum int {
    CMD_REQ,
    CMD_EVICT,
    CMD_STORE,
    CMD_DROP
  } tb_cmd_e;

  typedef struct {
    tb_cmd_e      kind;
    longint       cycle;
    req_opcode_e  opcode;
    line_addr_t   line_addr;
    atomic_op_e   atomic_op;
    logic [63:0]  value;
    logic [511:0] io_data;
    line_be_t     io_be;
    bit           fixed;
    int           word;
    logic [63:0]  compare;
  } tb_cmd_t;

  tb_cmd_t agent_cmd_q[NUM_AGENTS][$];
  int agent_outstanding[NUM_AGENTS];
  int agent_victims_open[NUM_AGENTS];

  function automatic void push_req(int agent, req_opcode_e opcode, line_addr_t line_addr,
                                   longint cycle = 0, atomic_op_e atomic_op = ATM_ADD);
    tb_cmd_t c;
    c.kind = CMD_REQ;
    c.cycle = cycle;
    c.opcode = opcode;
    c.line_addr = line_addr;
    c.atomic_op = atomic_op;
    c.value = '0;
    c.io_data = '0;
    c.io_be = '0;
    c.fixed = 0;
    agent_cmd_q[agent].push_back(c);
  endfunction

  function automatic void push_cmd(int agent, tb_cmd_e kind, line_addr_t line_addr,
                                   longint cycle = 0, logic [63:0] value = '0);
    tb_cmd_t c;
    c.kind = kind;
    c.cycle = cycle;
    c.line_addr = line_addr;
    c.value = value;
    agent_cmd_q[agent].push_back(c);
  endfunction

  // Request records, one per issued request
  typedef struct {
    int           agent;
    agent_txn_t   txn;
    req_opcode_e  opcode;
    line_addr_t   line_addr;
    longint       issue_cycle;
    longint       first_send_cycle;
    longint       send_cycle;
    int           sends;
    int           retries;
    longint       complete_cycle;
    bit           done;
    grant_state_e grant;
    int           ack_cnt;
    int           data_src;
    bit           poison;
    int           services_at_send;
    int           services_at_accept;
    int           service_index;
    longint       service_cycle;
    bit           have_snapshot;
    line_data_t   snapshot;
    bit           have_old;
    logic [63:0]  expected_old;
    longint       commit_cycle;
  } tb_rec_t;

  tb_rec_t req_log[$];
  int req_open[int];

  function automatic int rec_key(int agent, agent_txn_t txn);
    return agent * 256 + int'(txn);
  endfunction

  // Writes the home merges into a line (atomics and I/O writes). They land in
  // golden_mem once the home holds both data beats and every holder has
  // answered its INV_WB, which is before any later request to the line can be
  // served.
  typedef struct {
    int          rec;
    int          agent;
    trk_id_t     home_txn;
    line_addr_t  line_addr;
    bit          atomic;
    atomic_op_e  atomic_op;
    int          word;
    logic [63:0] operand;
    logic [63:0] compare;
    line_data_t  data;
    line_be_t    be;
    bit [1:0]    beats;
  } tb_merge_t;

  tb_merge_t pending_merge[$];

  function automatic logic [63:0] atomic_result(atomic_op_e op, logic [63:0] old, logic [63:0] x,
                                                logic [63:0] c);
    case (op)
      ATM_ADD:  return old + x;
      ATM_SWAP: return x;
      ATM_CAS:  return (old == c) ? x : old;
      ATM_SMIN: return ($signed(old) < $signed(x)) ? old : x;
      ATM_SMAX: return ($signed(old) > $signed(x)) ? old : x;
      ATM_UMIN: return (old < x) ? old : x;
      default:  return (old > x) ? old : x;
    endcase
  endfunction

  function automatic bit line_held(line_addr_t line_addr);
    for (int a = 0; a < NUM_CACHE_AGENTS; a++) if (copy_of(a, line_addr) != GS_I) return 1;
    return 0;
  endfunction

  function automatic void apply_merges();
    line_data_t value;
    logic [63:0] old;
    for (int i = 0; i < pending_merge.size(); i++) begin
      if (pending_merge[i].beats != 2'b11 || line_held(pending_merge[i].line_addr)) continue;
      value = golden_read(pending_merge[i].line_addr);
      if (pending_merge[i].atomic) begin
        old = value[pending_merge[i].word*64+:64];
        value[pending_merge[i].word*64+:64] = atomic_result(
            pending_merge[i].atomic_op, old, pending_merge[i].operand, pending_merge[i].compare);
        req_log[pending_merge[i].rec].have_old = 1;
        req_log[pending_merge[i].rec].expected_old = old;
      end else begin
        for (int b = 0; b < LINE_BYTES; b++)
        if (pending_merge[i].be[b]) value[b*8+:8] = pending_merge[i].data[b*8+:8];
      end
      golden_mem[pending_merge[i].line_addr] = value;
      pending_merge.delete(i);
      i--;
    end
  endfunction

  function automatic void note_wr_data(dat_msg_t d);
    for (int i = 0; i < pending_merge.size(); i++)
    if (pending_merge[i].agent == int'(d.src) && pending_merge[i].home_txn == trk_id_t'(d.txn))
      pending_merge[i].beats[d.beat] = 1'b1;
  endfunction

  // Lines whose next read data must come poisoned
  bit expect_poison[line_addr_t];
  // Beats an agent marks poisoned in the next dirty line it sends for a line (FWD_DATA and
  // SNP_RESP_DATA of one snoop), one shot
  logic [1:0] answer_poison[NUM_CACHE_AGENTS][line_addr_t];

  // Home-side services per line, in the order the home sent its grant or forward
  int line_services[line_addr_t];
  int line_arrivals[line_addr_t][$];

  function automatic int outstanding_total();
    int n;
    n = 0;
    for (int a = 0; a < NUM_AGENTS; a++) n += agent_outstanding[a] + agent_cmd_q[a].size();
    return n;
  endfunction

  function automatic bit tb_idle();
    return outstanding_total() == 0 && fab_inflight == 0;
  endfunction

  function automatic void reset_shared_state();
    for (int a = 0; a < NUM_AGENTS; a++) begin
      agent_to_fab_q[a].delete();
      fab_to_agent_q[a].delete();
      agent_cmd_q[a].delete();
      agent_outstanding[a] = 0;
      agent_victims_open[a] = 0;
      for (int c = 0; c < NUM_CH; c++) begin
        fab_hold_next[a][c] = 0;
        fab_hold_to[a][c]   = 0;
      end
    end
    for (int a = 0; a < NUM_CACHE_AGENTS; a++) begin
      agent_state[a].delete();
      agent_data[a].delete();
      victim_state[a].delete();
      victim_data[a].delete();
    end
    fab_inflight = 0;
    req_open.delete();
    line_services.delete();
    line_arrivals.delete();
    expect_poison.delete();
    foreach (answer_poison[a]) answer_poison[a].delete();
    pending_merge.delete();
    // dirty lines in the agents are lost with the reset, memory is what remains
    golden_mem.delete();
    foreach (mem_store[l]) golden_mem[l] = mem_store[l];
  endfunction

endpackage
