// Protocol monitor of the home slice. The abstraction map has two layers, port handshakes to
// protocol events and events to transactions, and each transaction is checked against the
// reference model at its commit point, after "Using a Formal Specification and a Model Checker
// to Monitor and Guide Simulation", sections "Abstraction Map Issues" and "Two-part recipe for
// map".
module wf_tb_monitor
  import wf_pkg::*;
  import wf_tb_ref_model::*;
#(
`ifdef WF_VARIANT_MD
    parameter variant_e VARIANT = VAR_MD
`else
    parameter variant_e VARIANT = VAR_SF
`endif
) (
    input logic      clk,
    input logic      rst_n,
    input slice_id_t slice_id,

    // Fabric inbound
    input logic                   fab_home_req_valid,
    input req_msg_t               fab_home_req,
    input logic     [NUM_CLS-1:0] home_fab_req_crd,
    input logic                   fab_home_rsp_valid,
    input rsp_msg_t               fab_home_rsp,
    input logic                   home_fab_rsp_crd,
    input logic                   fab_home_dat_valid,
    input dat_msg_t               fab_home_dat,
    input logic                   home_fab_dat_crd,

    // Fabric outbound
    input logic       home_fab_snp_valid,
    input snp_msg_t   home_fab_snp,
    input logic       fab_home_snp_crd,
    input logic       home_fab_rsp_valid,
    input rsp_msg_t   home_fab_rsp,
    input logic       fab_home_rsp_crd,
    input logic       home_fab_dat_valid,
    input dat_msg_t   home_fab_dat,
    input logic       fab_home_dat_crd,
    input logic       home_fab_retry_valid,
    input retry_msg_t home_fab_retry,
    input logic       fab_home_retry_ready,

    // AXI4 master
    input logic                    home_axi_arvalid,
    input logic                    axi_home_arready,
    input logic [    AXI_ID_W-1:0] home_axi_arid,
    input logic [  AXI_ADDR_W-1:0] home_axi_araddr,
    input logic [             7:0] home_axi_arlen,
    input logic [             2:0] home_axi_arsize,
    input logic [             1:0] home_axi_arburst,
    input logic [             3:0] home_axi_arcache,
    input logic [             2:0] home_axi_arprot,
    input logic                    axi_home_rvalid,
    input logic                    home_axi_rready,
    input logic [    AXI_ID_W-1:0] axi_home_rid,
    input logic [  AXI_DATA_W-1:0] axi_home_rdata,
    input logic [             1:0] axi_home_rresp,
    input logic                    axi_home_rlast,
    // MD metadata on RUSER, write poison and register data are not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ AXI_RUSER_W-1:0] axi_home_ruser,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    home_axi_awvalid,
    input logic                    axi_home_awready,
    input logic [    AXI_ID_W-1:0] home_axi_awid,
    input logic [  AXI_ADDR_W-1:0] home_axi_awaddr,
    input logic [             7:0] home_axi_awlen,
    input logic [             2:0] home_axi_awsize,
    input logic [             1:0] home_axi_awburst,
    input logic [             3:0] home_axi_awcache,
    input logic [             2:0] home_axi_awprot,
    input logic [AXI_AWUSER_W-1:0] home_axi_awuser,
    input logic                    home_axi_wvalid,
    input logic                    axi_home_wready,
    input logic [  AXI_DATA_W-1:0] home_axi_wdata,
    input logic [  AXI_STRB_W-1:0] home_axi_wstrb,
    input logic                    home_axi_wlast,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ AXI_WUSER_W-1:0] home_axi_wuser,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    axi_home_bvalid,
    input logic                    home_axi_bready,
    input logic [    AXI_ID_W-1:0] axi_home_bid,
    input logic [             1:0] axi_home_bresp,

    // APB registers
    input logic                  apb_home_psel,
    input logic                  apb_home_penable,
    input logic                  apb_home_pwrite,
    input logic [APB_ADDR_W-1:0] apb_home_paddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [APB_DATA_W-1:0] apb_home_pwdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [APB_DATA_W-1:0] home_apb_prdata,
    input logic                  home_apb_pready,
    input logic                  home_apb_pslverr,
    input logic                  home_irq,

    // Commit taps: the D3 result, and in MD the confirmation of a provisional one
    input logic        dir_res_valid,
    input dir_result_t dir_res,
    input logic        dir_res_prov,
    input logic        dir_confirm_valid,
    input trk_id_t     dir_confirm_id,

    input logic final_check
);

  localparam bit IS_SF = VARIANT == VAR_SF;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_BEAT = 3'd5;
  localparam logic [3:0] AXI_CACHE_LINE = 4'b0011;

  // Model with the AXI memory's contents as the starting point of every line
  /* verilator lint_off DECLFILENAME */
  class wf_mon_model extends wf_ref_model;
    function new(bit sf, slice_id_t slice);
      super.new(sf, slice);
    endfunction

    virtual function line_data_t mem_initial(line_addr_t line_addr);
      return wf_tb_pkg::mem_read(line_addr);
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

  // Layer 1 output: one protocol event per handshake
  typedef enum int {
    EV_REQ,
    EV_RETRY,
    EV_COMMIT,
    EV_SNP,
    EV_RSP_OUT,
    EV_DAT_OUT,
    EV_RSP_IN,
    EV_DAT_IN,
    EV_AR,
    EV_R,
    EV_AW,
    EV_W,
    EV_B
  } event_e;

  typedef struct {
    event_e kind;
    req_msg_t req;
    retry_msg_t retry;
    dir_result_t res;
    snp_msg_t snp;
    rsp_msg_t rsp;
    dat_msg_t dat;
    logic [AXI_ID_W-1:0] id;
    addr_t addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [AXI_AWUSER_W-1:0] user;
    beat_data_t data;
    beat_be_t strb;
    logic [1:0] resp;
    logic poison;
    logic last;
  } proto_event_t;

  // Half-assembled data messages and AXI bursts
  typedef struct {
    bit have[BEATS];
    dat_line_t line;
  } dat_part_t;

  typedef struct {
    wf_ref_read rd;
    int beats;
    line_data_t data;
    logic [BEATS-1:0] err;
    bit resp_error;
    // MD metadata-only read: no line data, only its error response counts
    bit meta_only;
    line_addr_t line;
  } read_part_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_addr_t line;
    logic [7:0] len;
  } aw_rec_t;

  typedef struct {
    int beats;
    line_data_t data;
    line_be_t strb;
  } w_part_t;

  wf_mon_model model;
  longint mon_checks;
  bit trace;
  bit final_done;
  proto_event_t events[$];
  longint cycle;

  dat_part_t dat_out_parts[int];
  dat_part_t dat_in_parts[int];
  read_part_t reads_by_id[1 << AXI_ID_W][$];
  line_addr_t writes_by_id[1 << AXI_ID_W][$];
  aw_rec_t aw_wait[$];
  w_part_t w_done[$];
  w_part_t w_cur;

  // Credits
  int out_credit[3];
  int req_credit_ret[NUM_CLS];
  int req_received[NUM_CLS];
  int rsp_credit_ret;
  int rsp_received;
  int dat_credit_ret;
  int dat_received;
  longint req_first_credit[NUM_CLS];
  longint rsp_first_credit;
  longint dat_first_credit;

  // Provisional D3 results, held until their confirmation or the entry's next result
  dir_result_t prov_res[TRK_ENTRIES];
  bit prov_held[TRK_ENTRIES];

  // Unspent grants per retry pool at the end of the last cycle
  int unspent_last[NUM_RPOOLS];

  // Held handshakes, for stability
  bit ar_held;
  bit aw_held;
  bit w_held;
  bit retry_held;
  logic [AXI_ID_W+AXI_ADDR_W+8+3+2-1:0] ar_last;
  logic [AXI_ID_W+AXI_ADDR_W+8+3+2-1:0] aw_last;
  logic [AXI_DATA_W+AXI_STRB_W:0] w_last;
  retry_msg_t retry_last;

  wf_tb_cov u_cov ();

  initial begin
    model = new(IS_SF, '0);
    // for tests that send stray agent messages on purpose, to see them logged and dropped
    model.allow_stray_inbound = $test$plusargs("mon_allow_stray_inbound");
    trace = $test$plusargs("mon_trace");
    final_done = 1'b0;
    cycle = 0;
    mon_checks = 0;
    clear_layer2();
  end

  function automatic void clear_layer2();
    dat_out_parts.delete();
    dat_in_parts.delete();
    for (int i = 0; i < (1 << AXI_ID_W); i++) begin
      reads_by_id[i].delete();
      writes_by_id[i].delete();
    end
    aw_wait.delete();
    w_done.delete();
    w_cur = '{default: '0};
    foreach (out_credit[i]) out_credit[i] = 0;
    foreach (req_credit_ret[i]) begin
      req_credit_ret[i] = 0;
      req_received[i]   = 0;
    end
    foreach (req_first_credit[i]) req_first_credit[i] = -1;
    rsp_first_credit = -1;
    dat_first_credit = -1;
    rsp_credit_ret = 0;
    rsp_received = 0;
    dat_credit_ret = 0;
    dat_received = 0;
    ar_held = 0;
    aw_held = 0;
    w_held = 0;
    retry_held = 0;
    foreach (prov_held[i]) prov_held[i] = 0;
    foreach (unspent_last[p]) unspent_last[p] = 0;
  endfunction

  function automatic void mon_error(string msg);
    wf_tb_pkg::tb_error({"monitor: ", msg});
  endfunction

  function automatic void mon_check(bit cond, string msg);
    wf_tb_pkg::tb_note_check();
    mon_checks++;
    if (!cond) mon_error(msg);
  endfunction

  function automatic line_addr_t axi_line(logic [AXI_ADDR_W-1:0] addr);
    return line_addr_t'(addr >> LINE_OFS_W);
  endfunction

  // Layer 1: handshakes to protocol events, plus port rules that need no transaction
  function automatic void collect_events();
    proto_event_t ev;
    logic [AXI_ID_W+AXI_ADDR_W+8+3+2-1:0] ar_now;
    logic [AXI_ID_W+AXI_ADDR_W+8+3+2-1:0] aw_now;
    logic [AXI_DATA_W+AXI_STRB_W:0] w_now;

    // inbound credits never exceed queue space
    for (int c = 0; c < NUM_CLS; c++) begin
      req_credit_ret[c] += int'(home_fab_req_crd[c]);
      if (home_fab_req_crd[c] && req_first_credit[c] < 0) req_first_credit[c] = cycle;
      if (fab_home_req_valid && class_of(fab_home_req.opcode) == req_class_e'(c)) req_received[c]++;
      if (home_fab_req_crd[c])
        mon_check(req_credit_ret[c] <= REQ_Q_DEPTH + req_received[c], $sformatf(
                  "REQ credits for class %s exceed the queue depth", req_class_e'(c)));
    end
    rsp_credit_ret += int'(home_fab_rsp_crd);
    dat_credit_ret += int'(home_fab_dat_crd);
    if (home_fab_rsp_crd && rsp_first_credit < 0) rsp_first_credit = cycle;
    if (home_fab_dat_crd && dat_first_credit < 0) dat_first_credit = cycle;
    if (fab_home_rsp_valid) rsp_received++;
    if (fab_home_dat_valid) dat_received++;
    if (home_fab_rsp_crd)
      mon_check(rsp_credit_ret <= RSP_IN_DEPTH + rsp_received,
                "RSP credits exceed the queue depth");
    if (home_fab_dat_crd)
      mon_check(dat_credit_ret <= DAT_IN_DEPTH + dat_received,
                "DAT credits exceed the queue depth");

    // outbound messages need a credit
    out_credit[0] += int'(fab_home_snp_crd);
    out_credit[1] += int'(fab_home_rsp_crd);
    out_credit[2] += int'(fab_home_dat_crd);
    if (home_fab_snp_valid) begin
      mon_check(out_credit[0] > 0, "SNP sent without a credit");
      out_credit[0]--;
    end
    if (home_fab_rsp_valid) begin
      mon_check(out_credit[1] > 0, "RSP sent without a credit");
      out_credit[1]--;
    end
    if (home_fab_dat_valid) begin
      mon_check(out_credit[2] > 0, "DAT sent without a credit");
      out_credit[2]--;
    end

    if (home_fab_retry_valid && !retry_held) check_retry_hold(home_fab_retry);

    // valid/ready channels hold their payload until taken
    if (retry_held)
      mon_check(home_fab_retry_valid && home_fab_retry == retry_last,
                "retry path dropped or changed a message before it was taken");
    retry_held = home_fab_retry_valid && !fab_home_retry_ready;
    retry_last = home_fab_retry;

    ar_now = {home_axi_arid, home_axi_araddr, home_axi_arlen, home_axi_arsize, home_axi_arburst};
    if (ar_held) mon_check(home_axi_arvalid && ar_now == ar_last, "AR changed before it was taken");
    aw_now = {home_axi_awid, home_axi_awaddr, home_axi_awlen, home_axi_awsize, home_axi_awburst};
    if (aw_held) mon_check(home_axi_awvalid && aw_now == aw_last, "AW changed before it was taken");
    w_now = {home_axi_wdata, home_axi_wstrb, home_axi_wlast};
    if (w_held) mon_check(home_axi_wvalid && w_now == w_last, "W changed before it was taken");

    // events, in the order layer 2 applies them within a cycle
    if (fab_home_req_valid) begin
      ev.kind = EV_REQ;
      ev.req  = fab_home_req;
      events.push_back(ev);
    end
    if (home_fab_retry_valid && fab_home_retry_ready) begin
      ev.kind  = EV_RETRY;
      ev.retry = home_fab_retry;
      events.push_back(ev);
    end
    // A provisional result commits at its confirmation, and a later result of its entry
    // replaces it and commits itself
    if (dir_confirm_valid) begin
      mon_check(prov_held[dir_confirm_id], $sformatf(
                "confirmation of tracker entry %0d, which holds no provisional result",
                dir_confirm_id));
      mon_check(!(dir_res_valid && dir_res.trk_id == dir_confirm_id), $sformatf(
                "confirmation and result of tracker entry %0d in one cycle", dir_confirm_id));
      if (prov_held[dir_confirm_id]) begin
        ev.kind = EV_COMMIT;
        ev.res  = prov_res[dir_confirm_id];
        events.push_back(ev);
        prov_held[dir_confirm_id] = 0;
      end
    end
    if (dir_res_valid && dir_res_prov) begin
      mon_check(!IS_SF && !prov_held[dir_res.trk_id], $sformatf(
                "second provisional result of tracker entry %0d", dir_res.trk_id));
      prov_res[dir_res.trk_id]  = dir_res;
      prov_held[dir_res.trk_id] = 1;
    end else if (dir_res_valid) begin
      prov_held[dir_res.trk_id] = 0;
      ev.kind = EV_COMMIT;
      ev.res  = dir_res;
      events.push_back(ev);
    end
    if (home_fab_snp_valid) begin
      ev.kind = EV_SNP;
      ev.snp  = home_fab_snp;
      events.push_back(ev);
    end
    if (home_fab_rsp_valid) begin
      ev.kind = EV_RSP_OUT;
      ev.rsp  = home_fab_rsp;
      events.push_back(ev);
    end
    if (home_fab_dat_valid) begin
      ev.kind = EV_DAT_OUT;
      ev.dat  = home_fab_dat;
      events.push_back(ev);
    end
    if (fab_home_rsp_valid) begin
      ev.kind = EV_RSP_IN;
      ev.rsp  = fab_home_rsp;
      events.push_back(ev);
    end
    if (fab_home_dat_valid) begin
      ev.kind = EV_DAT_IN;
      ev.dat  = fab_home_dat;
      events.push_back(ev);
    end
    // a read counts from the cycle it is first presented
    if (home_axi_arvalid && !ar_held) begin
      ev.kind  = EV_AR;
      ev.id    = home_axi_arid;
      ev.addr  = home_axi_araddr;
      ev.len   = home_axi_arlen;
      ev.size  = home_axi_arsize;
      ev.burst = home_axi_arburst;
      ev.cache = home_axi_arcache;
      ev.prot  = home_axi_arprot;
      events.push_back(ev);
    end
    if (axi_home_rvalid && home_axi_rready) begin
      ev.kind = EV_R;
      ev.id = axi_home_rid;
      ev.data = axi_home_rdata;
      ev.resp = axi_home_rresp;
      ev.poison = axi_home_ruser[AXI_RUSER_W-1];
      ev.last = axi_home_rlast;
      events.push_back(ev);
    end
    if (home_axi_awvalid && axi_home_awready) begin
      ev.kind  = EV_AW;
      ev.id    = home_axi_awid;
      ev.addr  = home_axi_awaddr;
      ev.len   = home_axi_awlen;
      ev.size  = home_axi_awsize;
      ev.burst = home_axi_awburst;
      ev.cache = home_axi_awcache;
      ev.prot  = home_axi_awprot;
      ev.user  = home_axi_awuser;
      events.push_back(ev);
    end
    if (home_axi_wvalid && axi_home_wready) begin
      ev.kind = EV_W;
      ev.data = home_axi_wdata;
      ev.strb = home_axi_wstrb;
      ev.last = home_axi_wlast;
      events.push_back(ev);
    end
    if (axi_home_bvalid && home_axi_bready) begin
      ev.kind = EV_B;
      ev.id   = axi_home_bid;
      ev.resp = axi_home_bresp;
      events.push_back(ev);
    end

    ar_held = home_axi_arvalid && !axi_home_arready;
    ar_last = ar_now;
    aw_held = home_axi_awvalid && !axi_home_awready;
    aw_last = aw_now;
    w_held  = home_axi_wvalid && !axi_home_wready;
    w_last  = w_now;
  endfunction

  // Layer 2 helpers: beats into whole data messages
  function automatic int dat_key(agent_id_t agent, dat_opcode_e opcode, agent_txn_t txn);
    return (int'(agent) * 4 + int'(opcode)) * 256 + int'(txn);
  endfunction

  function automatic bit add_beat(ref dat_part_t parts[int], input int key, input dat_msg_t d,
                                  input string dir, output dat_line_t line);
    dat_part_t p;
    if (parts.exists(key)) p = parts[key];
    else begin
      p.have = '{default: 0};
      p.line = '0;
      p.line.src = d.src;
      p.line.tgt = d.tgt;
      p.line.opcode = d.opcode;
      p.line.txn = d.txn;
      p.line.home_txn = d.home_txn;
      p.line.state = d.state;
      p.line.ack_cnt = d.ack_cnt;
    end
    // a test that sends stray messages on purpose may repeat an agent's beat; it is dropped
    if (dir == "agent" && p.have[d.beat] && model.allow_stray_inbound) return 1'b0;
    mon_check(
        !p.have[d.beat], $sformatf(
        "%s %s beat %0d to agent %0d txn %0d sent twice", dir, d.opcode.name(), d.beat, d.tgt, d.txn
        ));
    if (dir == "home")
      mon_check(
          d.beat == 1'b0 || p.have[0], $sformatf(
          "home sent beat 1 of %s to agent %0d txn %0d before beat 0", d.opcode.name(), d.tgt, d.txn
          ));
    mon_check(
        d.state == p.line.state && d.ack_cnt == p.line.ack_cnt && d.home_txn == p.line.home_txn,
        $sformatf(
        "%s %s to agent %0d txn %0d: beats disagree on state, ack count or home txn",
        dir,
        d.opcode.name(),
        d.tgt,
        d.txn
        ));
    p.have[d.beat] = 1'b1;
    p.line.data[d.beat*DATA_W+:DATA_W] = d.data;
    p.line.be[d.beat*BE_W+:BE_W] = d.be;
    p.line.poison[d.beat] = d.poison;
    line = p.line;
    if (p.have[0] && p.have[1]) begin
      parts.delete(key);
      return 1'b1;
    end
    parts[key] = p;
    return 1'b0;
  endfunction

  function automatic void sample_msg(int code);
    if (model.last_msg_valid) u_cov.sample_msg(code, model.last_msg_state, model.last_msg_depth);
  endfunction

  function automatic void check_axi_addr(string channel, logic [AXI_ADDR_W-1:0] addr,
                                         logic [7:0] len, logic [2:0] size, logic [1:0] burst,
                                         logic [3:0] cache, logic [2:0] prot);
    mon_check(cache == AXI_CACHE_LINE && prot == '0, $sformatf(
              "%s for line %h has cache %b prot %b", channel, axi_line(addr), cache, prot));
    mon_check(addr[LINE_OFS_W-1:0] == '0 && slice_of(axi_line(addr)) == slice_id, $sformatf(
              "%s address %h is not a line of slice %0d", channel, addr, slice_id));
    mon_check(
        (len == 8'd1 || (!IS_SF && len == 8'd0)) && size == AXI_SIZE_BEAT &&
              burst == AXI_BURST_INCR,
        $sformatf(
        "%s for line %h has len %0d size %0d burst %0d", channel, axi_line(addr), len, size, burst
        ));
  endfunction

  // A VICTIM or COH request is retried only after RETRY_HOLD cycles without an entry, counted
  // from its arrival at the REQ port to the first cycle its RETRY_ACK is offered
  function automatic void check_retry_hold(retry_msg_t msg);
    int key;
    longint waited;
    if (msg.opcode != RTY_RETRY_ACK || !(msg.cls inside {CLS_VICTIM, CLS_COH})) return;
    key = model.key_of(msg.tgt, msg.txn);
    if (!model.by_key.exists(key) || model.by_key[key].status != TS_ARRIVED) return;
    waited = cycle - model.by_key[key].arrive_cycle;
    mon_check(waited >= longint'(wf_pkg::RETRY_HOLD), $sformatf(
              "RETRY_ACK for %s offered %0d cycles after its arrival, before the hold of %0d",
              model.by_key[key].name(), waited, wf_pkg::RETRY_HOLD));
  endfunction

  function automatic req_pool_e pool_of_grant(int agent, int cls);
    case (req_class_e'(cls))
      CLS_VICTIM: return RPOOL_VICTIM;
      CLS_COH: return RPOOL_COH;
      CLS_IO_READ: return RPOOL_IO_READ;
      default: return (agent == IO_AGENT_BASE) ? RPOOL_IO0 : RPOOL_IO1;
    endcase
  endfunction

  // Grants sent and not yet spent by a resend at the REQ port, per retry pool, never above
  // GRANT_CAP. A CREDIT_GRANT counts from the first cycle it is offered.
  function automatic void check_grant_cap();
    int unspent[NUM_RPOOLS];
    req_pool_e pool;
    foreach (unspent[p]) unspent[p] = 0;
    for (int a = 0; a < NUM_AGENTS; a++)
    for (int c = 0; c < NUM_RETRY_CLS; c++)
    if (!(req_class_e'(c) == CLS_IO && a < IO_AGENT_BASE))
      unspent[pool_of_grant(a, c)] += model.grants_avail[a][c];
    if (home_fab_retry_valid && !fab_home_retry_ready && home_fab_retry.opcode == RTY_CREDIT_GRANT &&
        int'(home_fab_retry.tgt) < NUM_AGENTS &&
        !(home_fab_retry.cls == CLS_IO && int'(home_fab_retry.tgt) < IO_AGENT_BASE))
      unspent[pool_of_grant(int'(home_fab_retry.tgt), int'(home_fab_retry.cls))]++;
    foreach (unspent[p]) begin
      pool = req_pool_e'(p);
      if (unspent[p] > unspent_last[p])
        mon_check(unspent[p] <= wf_pkg::GRANT_CAP, $sformatf(
                  "retry pool %s has %0d grants unspent, more than %0d",
                  pool.name(), unspent[p], wf_pkg::GRANT_CAP));
      unspent_last[p] = unspent[p];
    end
  endfunction

  // Memory writes are judged once address and both data beats are in
  function automatic void pair_writes();
    aw_rec_t aw;
    w_part_t w;
    while (aw_wait.size() != 0 && w_done.size() != 0) begin
      aw = aw_wait.pop_front();
      w  = w_done.pop_front();
      mon_check(w.beats == int'(aw.len) + 1, $sformatf(
                "write of line %h has %0d W beats for len %0d", aw.line, w.beats, aw.len));
      // metadata-only writes carry no data
      if (!IS_SF && w.strb == '0) continue;
      model.on_axi_write(aw.line, w.data, w.strb);
    end
  endfunction

  function automatic void trace_event(proto_event_t ev);
    case (ev.kind)
      EV_REQ:
      $display(
          "[%0t] mon %0d REQ %s src %0d txn %0d line %h granted %0d",
          $time,
          cycle,
          ev.req.opcode.name(),
          ev.req.src,
          ev.req.txn,
          line_of_addr(
              ev.req.addr
          ),
          ev.req.granted
      );
      EV_RETRY:
      $display(
          "[%0t] mon %0d %s tgt %0d txn %0d %s",
          $time,
          cycle,
          ev.retry.opcode.name(),
          ev.retry.tgt,
          ev.retry.txn,
          ev.retry.cls.name()
      );
      EV_COMMIT: $display("[%0t] mon %0d COMMIT %s", $time, cycle, result_text(ev.res));
      EV_SNP: $display("[%0t] mon %0d SNP %s", $time, cycle, snp_text(ev.snp));
      EV_RSP_OUT: $display("[%0t] mon %0d RSP out %s", $time, cycle, rsp_text(ev.rsp));
      EV_RSP_IN: $display("[%0t] mon %0d RSP in %s", $time, cycle, rsp_text(ev.rsp));
      EV_DAT_OUT, EV_DAT_IN:
      $display(
          "[%0t] mon %0d DAT %s %s src %0d tgt %0d txn %0d beat %0d %s ack %0d poison %0d",
          $time,
          cycle,
          ev.kind == EV_DAT_OUT ? "out" : "in",
          ev.dat.opcode.name(),
          ev.dat.src,
          ev.dat.tgt,
          ev.dat.txn,
          ev.dat.beat,
          ev.dat.state.name(),
          ev.dat.ack_cnt,
          ev.dat.poison
      );
      EV_AR: $display("[%0t] mon %0d AR id %0d line %h", $time, cycle, ev.id, axi_line(ev.addr));
      EV_R:
      $display("[%0t] mon %0d R id %0d resp %0d last %0d", $time, cycle, ev.id, ev.resp, ev.last);
      EV_AW: $display("[%0t] mon %0d AW id %0d line %h", $time, cycle, ev.id, axi_line(ev.addr));
      EV_W: $display("[%0t] mon %0d W strb %h last %0d", $time, cycle, ev.strb, ev.last);
      EV_B: $display("[%0t] mon %0d B id %0d resp %0d", $time, cycle, ev.id, ev.resp);
      default: ;
    endcase
  endfunction

  // Directory error injection through INJECT (offset 0x00C, bit 1 UE)
  localparam logic [APB_ADDR_W-1:0] REG_INJECT = 12'h00c;

  function automatic void watch_apb();
    if (apb_home_psel && apb_home_penable && home_apb_pready && apb_home_pwrite &&
        apb_home_paddr == REG_INJECT && apb_home_pwdata[1]) begin
      model.ue_armed++;
      if (trace) $display("[%0t] mon %0d double-bit directory error injected", $time, cycle);
    end
  endfunction

  // Layer 2: events to transactions
  function automatic void apply_event(proto_event_t ev);
    dat_line_t line;
    read_part_t rp;
    aw_rec_t aw;
    line_addr_t wline;
    wf_ref_line meta_line;
    int commits_before;
    model.last_msg_valid = 1'b0;
    if (trace) trace_event(ev);
    case (ev.kind)
      EV_REQ: model.on_req(ev.req);

      EV_RETRY: begin
        model.on_retry(ev.retry);
        u_cov.sample_msg(MSG_RETRY + int'(ev.retry.opcode), DIR_I, 0);
      end

      EV_COMMIT: begin
        commits_before = model.commits;
        note_commit(ev.res);
        model.on_commit(ev.res);
        if (model.commits != commits_before)
          u_cov.sample_commit(model.last_depth, model.last_occupancy, model.last_hit,
                              model.last_state, ev.res.opcode, int'(model.last_row));
      end

      EV_SNP: begin
        if (ev.snp.opcode inside {SNP_FWD_SHARED, SNP_FWD_UNIQUE, SNP_FWD_ONCE})
          mon_check(int'(ev.snp.tgt) < NUM_CACHE_AGENTS && wf_tb_pkg::copy_of(
                    int'(ev.snp.tgt), ev.snp.line_addr) != GS_I, $sformatf(
                    "%s to agent %0d, which holds no copy of line %h",
                    ev.snp.opcode.name(),
                    ev.snp.tgt,
                    ev.snp.line_addr
                    ));
        model.on_snp(ev.snp);
        sample_msg(MSG_SNP + int'(ev.snp.opcode));
      end

      EV_RSP_OUT: begin
        model.on_rsp_out(ev.rsp);
        sample_msg(MSG_RSP_OUT + int'(ev.rsp.opcode));
      end

      EV_DAT_OUT: begin
        if (add_beat(
                dat_out_parts, dat_key(ev.dat.tgt, ev.dat.opcode, ev.dat.txn), ev.dat, "home", line
            )) begin
          model.on_dat_out(line);
          sample_msg(MSG_DAT_OUT + int'(line.opcode));
        end
      end

      EV_RSP_IN: begin
        model.on_rsp_in(ev.rsp);
        sample_msg(MSG_RSP_IN + int'(ev.rsp.opcode));
      end

      EV_DAT_IN: begin
        if (add_beat(
                dat_in_parts, dat_key(ev.dat.src, ev.dat.opcode, ev.dat.txn), ev.dat, "agent", line
            )) begin
          model.on_dat_in(line);
          sample_msg(MSG_DAT_IN + int'(line.opcode));
        end
      end

      EV_AR: begin
        check_axi_addr("AR", ev.addr, ev.len, ev.size, ev.burst, ev.cache, ev.prot);
        mon_check(reads_by_id[ev.id].size() == 0, $sformatf(
                  "AR id %0d reused while its read is outstanding", ev.id));
        rp.meta_only = !IS_SF && ev.len == 8'd0;
        rp.line = axi_line(ev.addr);
        rp.rd = rp.meta_only ? null : model.on_axi_ar(axi_line(ev.addr));
        rp.beats = 0;
        rp.data = '0;
        rp.err = '0;
        rp.resp_error = 1'b0;
        reads_by_id[ev.id].push_back(rp);
      end

      EV_R: begin
        if (reads_by_id[ev.id].size() == 0) begin
          mon_error($sformatf("R beat for id %0d with no read outstanding", ev.id));
        end else begin
          rp = reads_by_id[ev.id][0];
          if (rp.beats < BEATS) begin
            rp.data[rp.beats*DATA_W+:DATA_W] = ev.data;
            // a beat is bad on an error response or when memory returns it poisoned
            rp.err[rp.beats] = ev.resp[1] || ev.poison;
            rp.resp_error |= ev.resp[1];
          end
          rp.beats++;
          reads_by_id[ev.id][0] = rp;
          if (ev.last) begin
            mon_check(rp.beats == (rp.meta_only ? 1 : BEATS), $sformatf(
                      "read of line %h returned %0d beats", rp.line, rp.beats));
            if (!rp.meta_only) model.on_axi_r(rp.rd, rp.data, rp.err, rp.resp_error);
            else if (rp.resp_error) begin
              meta_line = model.line_of(rp.line);
              meta_line.axi_error = 1'b1;
            end
            void'(reads_by_id[ev.id].pop_front());
          end
        end
      end

      EV_AW: begin
        check_axi_addr("AW", ev.addr, ev.len, ev.size, ev.burst, ev.cache, ev.prot);
        mon_check(!IS_SF || ev.user == '0, $sformatf(
                  "AW for line %h has AWUSER %h in SF", axi_line(ev.addr), ev.user));
        mon_check(writes_by_id[ev.id].size() == 0, $sformatf(
                  "AW id %0d reused while its write is outstanding", ev.id));
        aw.id   = ev.id;
        aw.line = axi_line(ev.addr);
        aw.len  = ev.len;
        aw_wait.push_back(aw);
        writes_by_id[ev.id].push_back(aw.line);
        model.on_axi_aw(aw.line);
        pair_writes();
      end

      EV_W: begin
        if (w_cur.beats < BEATS) begin
          w_cur.data[w_cur.beats*DATA_W+:DATA_W] = ev.data;
          w_cur.strb[w_cur.beats*BE_W+:BE_W] = ev.strb;
        end
        w_cur.beats++;
        if (ev.last) begin
          w_done.push_back(w_cur);
          w_cur = '{default: '0};
          pair_writes();
        end
      end

      EV_B: begin
        if (writes_by_id[ev.id].size() == 0) begin
          mon_error($sformatf("B for id %0d with no write outstanding", ev.id));
        end else begin
          wline = writes_by_id[ev.id].pop_front();
          model.on_axi_b(wline, ev.resp[1]);
        end
      end

      default: ;
    endcase
  endfunction

  // The directory covers every agent that holds a copy of an idle line. A Victim's line stays
  // held until its agent has seen VIC_ACK, so that agent is skipped until then.
  function automatic void check_holders(line_addr_t line_addr, bit strict);
    dir_state_e   state;
    agent_vec_t   vec;
    grant_state_e held;
    model.dir_of(line_addr, state, vec);
    for (int a = 0; a < NUM_CACHE_AGENTS; a++) begin
      held = wf_tb_pkg::copy_of(a, line_addr);
      if (held == GS_I) continue;
      if (!strict && model.victim_exempt(a, line_addr)) continue;
      mon_check(state != DIR_I && vec[a] && (held == GS_S || state == DIR_E), $sformatf(
                "line %h: agent %0d holds %s but the directory is %s/%b",
                line_addr,
                a,
                held.name(),
                state.name(),
                vec
                ));
    end
  endfunction

  // At a commit the line's last transaction has completed, so the directory must already
  // cover every copy and at most one agent may write
  function automatic void note_commit(dir_result_t res);
    int key;
    key = wf_tb_pkg::rec_key(int'(res.req_agent), res.req_txn);
    if (wf_tb_pkg::req_open.exists(key))
      wf_tb_pkg::req_log[wf_tb_pkg::req_open[key]].commit_cycle = cycle;
    if (model.line_idle(res.line_addr) || (model.lines[res.line_addr].evict == null &&
                                           model.lines[res.line_addr].active == null)) begin
      check_holders(res.line_addr, 1'b0);
      wf_tb_pkg::check_swmr(res.line_addr);
    end
  endfunction

  function automatic void prune_victim_exemptions();
    for (int i = model.vic_acked_agent.size() - 1; i >= 0; i--) begin
      if (wf_tb_pkg::copy_of(model.vic_acked_agent[i], model.vic_acked_line[i]) == GS_I)
        model.victim_exempt_clear(model.vic_acked_agent[i], model.vic_acked_line[i]);
    end
  endfunction

  function automatic void drain_model();
    for (int i = 0; i < model.checks; i++) wf_tb_pkg::tb_note_check();
    mon_checks += longint'(model.checks);
    model.checks = 0;
    foreach (model.errors[i]) wf_tb_pkg::tb_error({"model: ", model.errors[i]});
    model.errors.delete();
  endfunction

  function automatic bit credits_settled(longint first_credit);
    return first_credit >= 0 && cycle - first_credit > 64;
  endfunction

  function automatic void end_of_test();
    bit seen[line_addr_t];
    grant_state_e held[line_addr_t];
    int rows_seen;
    final_done = 1'b1;
    model.final_check();
    prune_victim_exemptions();
    foreach (prov_held[i])
      mon_check(!prov_held[i], $sformatf(
                "provisional result of tracker entry %0d never confirmed or replaced", i));

    // every line the directory or an agent knows about
    foreach (model.lines[l]) seen[l] = 1'b1;
    for (int a = 0; a < NUM_CACHE_AGENTS; a++) begin
      held = wf_tb_pkg::agent_state[a];
      foreach (held[l]) seen[l] = 1'b1;
      held = wf_tb_pkg::victim_state[a];
      foreach (held[l]) seen[l] = 1'b1;
    end
    foreach (seen[l]) if (model.line_idle(l)) check_holders(l, 1'b1);

    // Every credit is back and nothing is half sent. A test that ends within a few cycles of
    // the first credit of a channel may still see the initial credits being handed out.
    for (int c = 0; c < NUM_CLS; c++)
    if (credits_settled(req_first_credit[c]))
      mon_check(req_credit_ret[c] == REQ_Q_DEPTH + req_received[c], $sformatf(
                "REQ class %s: %0d credits returned for %0d requests",
                req_class_e'(c),
                req_credit_ret[c],
                req_received[c]
                ));
    if (credits_settled(rsp_first_credit))
      mon_check(rsp_credit_ret == RSP_IN_DEPTH + rsp_received, $sformatf(
                "RSP: %0d credits returned for %0d messages", rsp_credit_ret, rsp_received));
    if (credits_settled(dat_first_credit))
      mon_check(dat_credit_ret == DAT_IN_DEPTH + dat_received, $sformatf(
                "DAT: %0d credits returned for %0d beats", dat_credit_ret, dat_received));
    mon_check(dat_out_parts.size() == 0, "a data message from the home has only one beat");
    mon_check(dat_in_parts.size() == 0, "a data message to the home has only one beat");
    mon_check(aw_wait.size() == 0 && w_done.size() == 0 && w_cur.beats == 0,
              "an AXI write has its address or its data missing");
    for (int i = 0; i < (1 << AXI_ID_W); i++) begin
      mon_check(reads_by_id[i].size() == 0, $sformatf("AXI read id %0d never completed", i));
      mon_check(writes_by_id[i].size() == 0, $sformatf("AXI write id %0d never answered", i));
    end
    drain_model();

    rows_seen = 0;
    foreach (model.row_hits[r]) if (model.row_hits[r] != 0) rows_seen++;
    $display("[%0t] monitor: %0d commits, %0d decision rows seen, %0d checks", $time,
             model.commits, rows_seen, mon_checks);
  endfunction

  always @(posedge clk) on_clock();

  // A test stopped early (watchdog) never pulses final_check; list what was still open
  final begin
    if (!final_done) begin
      foreach (model.by_key[k])
      $display(
          "monitor: open at the end: %s, owes%s", model.by_key[k].name(), model.by_key[k].owed()
      );
    end
  end

  function automatic void on_clock();
    cycle++;
    model.now = cycle;
    model.slice_id = slice_id;
    if (!rst_n) begin
      // no port moves while in reset
      if (home_fab_snp_valid || home_fab_rsp_valid || home_fab_dat_valid || home_fab_retry_valid ||
          home_fab_req_crd != '0 || home_fab_rsp_crd || home_fab_dat_crd || home_axi_arvalid ||
          home_axi_awvalid || home_axi_wvalid || home_axi_rready || home_axi_bready ||
          home_apb_pready || home_apb_pslverr || home_apb_prdata != '0 || home_irq)
        mon_error("a port is active while the slice is in reset");
      if (trace) $display("[%0t] mon %0d in reset", $time, cycle);
      model.reset();
      events.delete();
      clear_layer2();
    end else begin
      watch_apb();
      collect_events();
      while (events.size() != 0) apply_event(events.pop_front());
      check_grant_cap();
      while (model.idle_lines.size() != 0) check_holders(model.idle_lines.pop_front(), 1'b0);
      prune_victim_exemptions();
      drain_model();
      if (final_check) end_of_test();
    end
  endfunction

endmodule
