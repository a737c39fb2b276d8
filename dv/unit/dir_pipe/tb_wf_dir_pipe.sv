// Directory pipeline unit test against a behavioural directory
module tb_wf_dir_pipe;
  import wf_pkg::*;

  localparam int unsigned SweepCycles = 256;
  localparam int unsigned MetaLsb = SF_WAYS * SF_ENTRY_W;
  localparam int unsigned DegradedBit = MetaLsb + SF_PLRU_W;

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------

  logic        clk;
  logic        rst_n;
  logic        trk_dir_req_valid;
  dir_lookup_t trk_dir_req;
  logic        dir_trk_req_ready;
  logic        trk_dir_cmpl_valid;
  trk_id_t     trk_dir_cmpl_id;
  logic        dir_res_valid;
  dir_result_t dir_res;
  logic        dir_ing_init_done;
  cfg_t        cfg;
  err_evt_t    dir_ras_err;
  perf_vec_t   dir_perf;
  logic        snp_dir_stall;
  bit          stall_random = 1'b0;

  // Snoop engine backpressure at random in the random tests, which must only delay lookups
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_dir_stall <= 1'b0;
    end else begin
      snp_dir_stall <= stall_random && ($urandom_range(15) == 0);
    end
  end

  wf_dir_pipe #(
      .VARIANT(VAR_SF)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .trk_dir_req_valid (trk_dir_req_valid),
      .trk_dir_req       (trk_dir_req),
      .dir_trk_req_ready (dir_trk_req_ready),
      .trk_dir_cmpl_valid(trk_dir_cmpl_valid),
      .trk_dir_cmpl_id   (trk_dir_cmpl_id),
      .snp_dir_stall     (snp_dir_stall),
      .dir_res_valid     (dir_res_valid),
      .dir_res           (dir_res),
      .dir_ing_init_done (dir_ing_init_done),
      .mem_dir_meta_valid(1'b0),
      .mem_dir_meta      ('0),
      .cfg               (cfg),
      .dir_ras_err       (dir_ras_err),
      .dir_perf          (dir_perf)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------------

  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("%0t FAIL %s", $time, what);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Addresses, written from the set and tag definitions
  // ---------------------------------------------------------------------------------------------

  function automatic sf_set_t tb_set_of(input line_addr_t line);
    logic [ADDR_W-1:0] pa;
    pa = {line, 6'b0};
    return pa[20:10] ^ pa[31:21];
  endfunction

  function automatic sf_tag_t tb_tag_of(input line_addr_t line);
    logic [ADDR_W-1:0] pa;
    pa = {line, 6'b0};
    return pa[47:21];
  endfunction

  function automatic line_addr_t make_line(input sf_set_t set, input sf_tag_t tag);
    logic [ADDR_W-1:0] pa;
    pa        = '0;
    pa[47:21] = tag;
    pa[20:10] = set ^ tag[10:0];
    pa[9:6]   = 4'($urandom);
    return pa[47:6];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // RAM backdoor: bank = set[2:0], row = set[10:3], way w at bits [52w +: 52] as {check, data}
  // ---------------------------------------------------------------------------------------------

  `define TB_BANK(b) u_dut.u_ram.g_bank[b]
  `define TB_RD(b) {`TB_BANK(b).g_macro[2].u_sram.backdoor_read(row), \
                  `TB_BANK(b).g_macro[1].u_sram.backdoor_read(row), \
                  `TB_BANK(b).g_macro[0].u_sram.backdoor_read(row)}
  `define TB_WR(b) begin \
    `TB_BANK(b).g_macro[0].u_sram.backdoor_write(row, data[255:0]); \
    `TB_BANK(b).g_macro[1].u_sram.backdoor_write(row, data[511:256]); \
    `TB_BANK(b).g_macro[2].u_sram.backdoor_write(row, data[767:512]); \
  end

  function automatic logic [SF_ROW_W-1:0] ram_read(input sf_set_t set);
    logic [SF_ROW_ADDR_W-1:0] row;
    row = set[10:3];
    case (set[2:0])
      3'd0: return `TB_RD(0);
      3'd1: return `TB_RD(1);
      3'd2: return `TB_RD(2);
      3'd3: return `TB_RD(3);
      3'd4: return `TB_RD(4);
      3'd5: return `TB_RD(5);
      3'd6: return `TB_RD(6);
      default: return `TB_RD(7);
    endcase
  endfunction

  task automatic ram_write(input sf_set_t set, input logic [SF_ROW_W-1:0] data);
    logic [SF_ROW_ADDR_W-1:0] row;
    row = set[10:3];
    case (set[2:0])
      3'd0: `TB_WR(0)
      3'd1: `TB_WR(1)
      3'd2: `TB_WR(2)
      3'd3: `TB_WR(3)
      3'd4: `TB_WR(4)
      3'd5: `TB_WR(5)
      3'd6: `TB_WR(6)
      default: `TB_WR(7)
    endcase
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reference directory and transaction bookkeeping
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    dir_state_e state;
    agent_vec_t vec;
    sf_way_t    way;
  } ref_line_t;

  typedef struct packed {
    logic [SF_WAYS-1:0]                  valid;
    logic [SF_WAYS-1:0][LINE_ADDR_W-1:0] line;
    logic                                degraded;
  } ref_set_t;

  typedef struct packed {
    sf_set_t set;
    sf_way_t way;
    trk_id_t trk_id;
    longint  commit;
    longint  cmpl;
  } busy_rec_t;

  typedef struct packed {
    trk_id_t trk_id;
    longint  due;
  } cmpl_rec_t;

  ref_line_t   ref_dir             [line_addr_t];
  ref_set_t    ref_sets            [   sf_set_t];
  busy_rec_t   busy_hist           [          $];
  cmpl_rec_t   cmpl_q              [          $];
  dir_lookup_t drv_q               [          $];
  bit          line_open           [line_addr_t];
  bit          ce_plant            [   sf_set_t];
  int          ue_plant            [   sf_set_t];

  bit          open_valid          [TRK_ENTRIES];
  dir_lookup_t open_lookup         [TRK_ENTRIES];
  longint      open_accept         [TRK_ENTRIES];
  bit          trk_used            [TRK_ENTRIES];

  longint      cycle = 0;
  longint      sweep_cycles = 0;
  longint      reset_release = 0;
  longint      first_accept = -1;
  int unsigned park_count = 0;
  int unsigned result_count = 0;
  int unsigned accept_count = 0;
  int unsigned ce_count = 0;
  int unsigned ue_count = 0;
  bit          auto_cmpl = 1'b1;
  int unsigned cmpl_delay_max = 20;
  bit          in_reset = 1'b1;

  function automatic void clear_model();
    ref_dir.delete();
    ref_sets.delete();
    busy_hist.delete();
    cmpl_q.delete();
    drv_q.delete();
    line_open.delete();
    ce_plant.delete();
    ue_plant.delete();
    for (int unsigned id = 0; id < TRK_ENTRIES; id++) begin
      open_valid[id] = 1'b0;
      trk_used[id]   = 1'b0;
    end
    park_count   = 0;
    ce_count     = 0;
    ue_count     = 0;
    first_accept = -1;
  endfunction

  function automatic ref_set_t get_set(input sf_set_t set);
    if (!ref_sets.exists(set)) begin
      ref_sets[set] = '0;
    end
    return ref_sets[set];
  endfunction

  // A way is busy for a lookup whose result is in cycle c if its transaction committed before
  // c and had not completed before the lookup's busy compare in c-2
  function automatic bit ref_busy(input sf_set_t set, input sf_way_t way, input longint now);
    foreach (busy_hist[index]) begin
      if ((busy_hist[index].set == set) && (busy_hist[index].way == way)
          && (busy_hist[index].commit <= now - 1)
          && ((busy_hist[index].cmpl < 0) || (busy_hist[index].cmpl >= now - 2))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic ack_cnt_t count_ones(input agent_vec_t vec);
    ack_cnt_t count = '0;
    for (int unsigned agent = 0; agent < NUM_CACHE_AGENTS; agent++) begin
      count += ack_cnt_t'(vec[agent]);
    end
    return count;
  endfunction

  // Decision table on the main path
  function automatic dir_result_t ref_decide(input dir_lookup_t lookup, input bit present,
                                             input ref_line_t line, input bit unknown,
                                             output bit proto);
    dir_result_t expect_res;
    bit          is_read;
    bit          cache_req;
    agent_vec_t  req_bit;
    bit          unique_req;

    expect_res = '0;
    expect_res.trk_id = lookup.trk_id;
    expect_res.opcode = lookup.opcode;
    expect_res.req_agent = lookup.req_agent;
    expect_res.req_txn = lookup.req_txn;
    expect_res.line_addr = lookup.line_addr;
    expect_res.set = tb_set_of(lookup.line_addr);
    expect_res.hit = present;
    expect_res.way = present ? line.way : '0;
    expect_res.prev_state = present ? line.state : DIR_I;
    expect_res.prev_vec = present ? line.vec : '0;
    expect_res.next_state = expect_res.prev_state;
    expect_res.next_vec = expect_res.prev_vec;
    expect_res.grant_state = GS_I;

    is_read = (lookup.opcode == REQ_READ_SHARED) || (lookup.opcode == REQ_READ_UNIQUE);
    unique_req = (lookup.opcode == REQ_READ_UNIQUE);
    cache_req = (lookup.req_agent < NUM_CACHE_AGENTS);
    req_bit = cache_req ? agent_vec_t'(1) << lookup.req_agent[3:0] : '0;
    proto = is_read && !cache_req;

    if (is_read && cache_req) begin
      expect_res.compack = 1'b1;
      if (unknown) begin
        expect_res.holders_unknown = 1'b1;
        expect_res.invwb_vec = '1;
        expect_res.mem_data = 1'b1;
        expect_res.data_rsp = 1'b1;
        expect_res.grant_state = GS_E;
        expect_res.next_state = DIR_E;
        expect_res.next_vec = req_bit;
        proto = (expect_res.prev_state == DIR_E) && ((expect_res.prev_vec & req_bit) != 0);
      end else begin
        case (expect_res.prev_state)
          DIR_S: begin
            expect_res.mem_data = 1'b1;
            expect_res.data_rsp = 1'b1;
            if (unique_req) begin
              expect_res.grant_state = GS_E;
              expect_res.inv_vec     = expect_res.prev_vec & ~req_bit;
              expect_res.ack_cnt     = count_ones(expect_res.inv_vec);
              expect_res.next_state  = DIR_E;
              expect_res.next_vec    = req_bit;
            end else begin
              expect_res.grant_state = GS_S;
              expect_res.next_state  = DIR_S;
              expect_res.next_vec    = expect_res.prev_vec | req_bit;
            end
          end
          DIR_E: begin
            if ((expect_res.prev_vec & req_bit) != 0) begin
              proto                  = 1'b1;
              expect_res.mem_data    = 1'b1;
              expect_res.data_rsp    = 1'b1;
              expect_res.grant_state = GS_E;
              expect_res.next_state  = DIR_E;
              expect_res.next_vec    = req_bit;
            end else begin
              expect_res.fwd = 1'b1;
              for (int unsigned agent = 0; agent < NUM_CACHE_AGENTS; agent++) begin
                if (expect_res.prev_vec[agent]) begin
                  expect_res.fwd_tgt = agent_id_t'(agent);
                end
              end
              if (unique_req) begin
                expect_res.fwd_opcode  = SNP_FWD_UNIQUE;
                expect_res.grant_state = GS_E;
                expect_res.next_state  = DIR_E;
                expect_res.next_vec    = req_bit;
              end else begin
                expect_res.fwd_opcode  = SNP_FWD_SHARED;
                expect_res.grant_state = GS_S;
                expect_res.next_state  = DIR_S;
                expect_res.next_vec    = expect_res.prev_vec | req_bit;
              end
            end
          end
          default: begin
            expect_res.mem_data    = 1'b1;
            expect_res.data_rsp    = 1'b1;
            expect_res.grant_state = GS_E;
            expect_res.next_state  = DIR_E;
            expect_res.next_vec    = req_bit;
          end
        endcase
      end
    end
    return expect_res;
  endfunction

  // Fields that carry no meaning in a result are cleared before comparing
  function automatic dir_result_t normalise(input dir_result_t res);
    dir_result_t out = res;
    if (!out.fwd) begin
      out.fwd_opcode = SNP_FWD_SHARED;
      out.fwd_tgt    = '0;
    end
    if (!out.rsp) begin
      out.rsp_opcode = RSP_COMP_ACK;
    end
    return out;
  endfunction

  // Uncorrectable error seen by the pipeline: the planted way loses its line, the set degrades
  function automatic void apply_ue(input line_addr_t line);
    sf_set_t  set;
    ref_set_t entry;
    set = tb_set_of(line);
    check(ue_plant.exists(set), $sformatf("UE reported for set %h with no error placed", set));
    if (ue_plant.exists(set)) begin
      entry = get_set(set);
      if ((ue_plant[set] < SF_WAYS) && entry.valid[ue_plant[set]]) begin
        ref_dir.delete(entry.line[ue_plant[set]]);
        entry.valid[ue_plant[set]] = 1'b0;
      end
      entry.degraded = 1'b1;
      ref_sets[set]  = entry;
      ue_plant.delete(set);
    end
  endfunction

  function automatic void apply_ce(input line_addr_t line);
    sf_set_t set;
    set = tb_set_of(line);
    check(ce_plant.exists(set), $sformatf("CE reported for set %h with no error placed", set));
    ce_plant.delete(set);
  endfunction

  function automatic bit check_result(input dir_result_t res, input bit ue_now, output bit proto);
    dir_lookup_t lookup;
    sf_set_t     set;
    ref_set_t    entry;
    ref_line_t   line;
    bit          present;
    bit          supported;
    bit          unknown;
    dir_result_t expect_res;
    dir_result_t got;
    bit          ok;

    proto = 1'b0;
    if (!open_valid[res.trk_id]) begin
      check(1'b0, $sformatf("result for entry %0d with no open lookup", res.trk_id));
      return 1'b0;
    end
    lookup = open_lookup[res.trk_id];
    set = tb_set_of(lookup.line_addr);
    entry = get_set(set);
    present = ref_dir.exists(lookup.line_addr);
    line = present ? ref_dir[lookup.line_addr] : '0;
    supported = ((lookup.opcode == REQ_READ_SHARED) || (lookup.opcode == REQ_READ_UNIQUE))
        && (lookup.req_agent < NUM_CACHE_AGENTS);
    unknown = supported && (ue_now || (!present && entry.degraded));

    expect_res = ref_decide(lookup, present, line, unknown, proto);
    got = normalise(res);
    ok = 1'b1;

    // A miss may take any way that is invalid and not busy
    if (!present) begin
      expect_res.way = got.way;
      if (supported) begin
        check(got.way < SF_WAYS, $sformatf("way %0d out of range", got.way));
        check(!entry.valid[got.way], $sformatf(
              "miss of line %h took valid way %0d of set %h", lookup.line_addr, got.way, set));
        check(!ref_busy(set, got.way, cycle), $sformatf(
              "miss of line %h took busy way %0d of set %h", lookup.line_addr, got.way, set));
      end
    end

    if (got != expect_res) begin
      ok = 1'b0;
      $display("  line %h agent %0d opcode %s present %0d unknown %0d", lookup.line_addr,
               lookup.req_agent, lookup.opcode.name(), present, unknown);
      $display("  expected %p", expect_res);
      $display("  got      %p", got);
    end
    check(ok, $sformatf("result of entry %0d", res.trk_id));

    if (supported) begin
      ref_dir[lookup.line_addr] = '{
          state: expect_res.next_state,
          vec: expect_res.next_vec,
          way: got.way
      };
      entry.valid[got.way] = 1'b1;
      entry.line[got.way] = lookup.line_addr;
      ref_sets[set] = entry;
      busy_hist.push_back('{set: set, way: got.way, trk_id: res.trk_id, commit: cycle, cmpl: -1
                          });
    end
    open_valid[res.trk_id] = 1'b0;
    if (auto_cmpl) begin
      cmpl_q.push_back('{trk_id: res.trk_id,
                       due: cycle + 1 + longint'($urandom_range(cmpl_delay_max, 0))});
    end
    return ok;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Drivers: inputs change on the falling edge
  // ---------------------------------------------------------------------------------------------

  always @(negedge clk) begin
    int pick;
    trk_dir_req_valid = (drv_q.size() > 0);
    if (drv_q.size() > 0) begin
      trk_dir_req = drv_q[0];
    end
    pick = -1;
    foreach (cmpl_q[index]) begin
      if ((pick < 0) && (cmpl_q[index].due <= cycle)) begin
        pick = index;
      end
    end
    trk_dir_cmpl_valid = 1'b0;
    if (rst_n && (pick >= 0)) begin
      trk_dir_cmpl_valid = 1'b1;
      trk_dir_cmpl_id    = cmpl_q[pick].trk_id;
      cmpl_q.delete(pick);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Monitor: everything is sampled on the rising edge that ends cycle `cycle`
  // ---------------------------------------------------------------------------------------------

  always @(posedge clk) begin
    bit proto;
    bit ue_now;
    if (rst_n) begin
      if (!dir_ing_init_done) begin
        sweep_cycles++;
        check(!dir_res_valid && !dir_trk_req_ready, "activity during the init sweep");
      end

      ue_now = 1'b0;
      if (dir_ras_err.hit[ERR_DIR_UE]) begin
        ue_count++;
        ue_now = 1'b1;
        apply_ue(dir_ras_err.line_addr);
      end
      if (dir_ras_err.hit[ERR_DIR_CE]) begin
        ce_count++;
        apply_ce(dir_ras_err.line_addr);
      end
      check(
          (dir_ras_err.hit & ~((8'(1) << ERR_DIR_UE) | (8'(1) << ERR_DIR_CE)
            | (8'(1) << ERR_PROTO))) == '0,
          "error class outside the directory's own");

      proto = 1'b0;
      if (dir_res_valid) begin
        result_count++;
        void'(check_result(dir_res, ue_now, proto));
        check(
            !(dir_ras_err.hit[ERR_DIR_UE] || dir_ras_err.hit[ERR_DIR_CE]
              || dir_ras_err.hit[ERR_PROTO]) || (dir_ras_err.line_addr == dir_res.line_addr
              && dir_ras_err.agent == dir_res.req_agent),
            "error event names the lookup");
      end
      if (dir_ras_err.hit[ERR_PROTO] != proto) begin
        check(1'b0, $sformatf(
              "protocol error flag %0d, expected %0d", dir_ras_err.hit[ERR_PROTO], proto));
      end

      if (dir_perf[PERF_DIR_HIT] != (dir_res_valid && dir_res.hit)
          || dir_perf[PERF_DIR_MISS] != (dir_res_valid && !dir_res.hit)) begin
        check(1'b0, "hit and miss events do not follow the results");
      end
      if (dir_perf[PERF_DIR_PARK]) begin
        park_count++;
      end

      if (trk_dir_cmpl_valid) begin
        foreach (busy_hist[index]) begin
          if ((busy_hist[index].trk_id == trk_dir_cmpl_id) && (busy_hist[index].cmpl < 0)) begin
            busy_hist[index].cmpl = cycle;
          end
        end
        line_open.delete(open_lookup[trk_dir_cmpl_id].line_addr);
        trk_used[trk_dir_cmpl_id] = 1'b0;
      end
      while ((busy_hist.size() > 0) && (busy_hist[0].cmpl >= 0) && (busy_hist[0].cmpl + 8 < cycle)) begin
        void'(busy_hist.pop_front());
      end

      if (trk_dir_req_valid && dir_trk_req_ready) begin
        open_valid[trk_dir_req.trk_id]  = 1'b1;
        open_lookup[trk_dir_req.trk_id] = trk_dir_req;
        open_accept[trk_dir_req.trk_id] = cycle;
        accept_count++;
        if (first_accept < 0) begin
          first_accept = cycle;
        end
        void'(drv_q.pop_front());
      end
    end
    cycle++;
  end

  // ---------------------------------------------------------------------------------------------
  // Test helpers, all called just after a rising edge
  // ---------------------------------------------------------------------------------------------

  task automatic tick(input int unsigned count = 1);
    repeat (count) @(posedge clk);
    #1;
  endtask

  // Inputs of the cycle are driven and settled just after the falling edge
  task automatic sample_point();
    @(negedge clk);
    #1;
  endtask

  function automatic int alloc_trk();
    for (int unsigned id = 0; id < TRK_ENTRIES; id++) begin
      if (!trk_used[id]) begin
        trk_used[id] = 1'b1;
        return id;
      end
    end
    return -1;
  endfunction

  function automatic int issue(input line_addr_t line, input agent_id_t agent,
                               input req_opcode_e opcode);
    int id;
    id = alloc_trk();
    if (id < 0) begin
      return -1;
    end
    line_open[line] = 1'b1;
    drv_q.push_back('{trk_id: trk_id_t'(id), opcode: opcode, req_agent: agent,
                    req_txn: agent_txn_t'($urandom), line_addr: line});
    return id;
  endfunction

  function automatic req_opcode_e random_read();
    return ($urandom_range(1, 0) == 1) ? REQ_READ_UNIQUE : REQ_READ_SHARED;
  endfunction

  function automatic int unsigned open_count();
    int unsigned count = 0;
    for (int unsigned id = 0; id < TRK_ENTRIES; id++) begin
      count += open_valid[id];
    end
    return count;
  endfunction

  function automatic void send_cmpl(input int id, input longint due);
    cmpl_q.push_back('{trk_id: trk_id_t'(id), due: due});
  endfunction

  // Wait until everything issued has committed (parked lookups excepted) and completed
  task automatic settle(input int unsigned parked = 0, input int unsigned limit = 5000);
    int unsigned waited = 0;
    while (((drv_q.size() > 0) || (open_count() > parked) || (auto_cmpl && cmpl_q.size() > 0))
           && (waited < limit)) begin
      tick();
      waited++;
    end
    check(waited < limit, $sformatf("pipeline did not settle, %0d lookups open", open_count()));
    tick(12);
  endtask

  task automatic do_reset(input bit random_ram);
    @(negedge clk);
    rst_n = 1'b0;
    in_reset = 1'b1;
    cfg = '0;
    clear_model();
    repeat (3) @(negedge clk);
    if (random_ram) begin
      for (int unsigned set = 0; set < SF_SETS; set++) begin
        logic [SF_ROW_W-1:0] data;
        for (int unsigned word = 0; word < SF_ROW_W / 32; word++) begin
          data[word*32+:32] = $urandom;
        end
        ram_write(sf_set_t'(set), data);
      end
    end
    sweep_cycles = 0;
    rst_n = 1'b1;
    in_reset = 1'b0;
    reset_release = cycle;
    while (!dir_ing_init_done) begin
      tick();
    end
    check(sweep_cycles == SweepCycles, $sformatf("init sweep took %0d cycles", sweep_cycles));
  endtask

  // Rows of every set the reference knows, compared after the write queue has drained
  task automatic scan_ram();
    foreach (ref_sets[set]) begin
      logic [SF_ROW_W-1:0] row;
      bit ok;
      row = ram_read(set);
      ok  = (row[SF_ROW_W-1:SF_ROW_USED_W] == '0) && (row[DegradedBit] == ref_sets[set].degraded);
      for (int unsigned way = 0; way < SF_WAYS; way++) begin
        sf_entry_t expect_entry;
        expect_entry = '0;
        if (ref_sets[set].valid[way]) begin
          line_addr_t line;
          line = ref_sets[set].line[way];
          expect_entry = '{
              tag: tb_tag_of(line),
              state: ref_dir[line].state,
              vec: ref_dir[line].vec
          };
        end
        if (row[way*SF_ENTRY_W+:SF_ENTRY_DATA_W] != expect_entry) begin
          ok = 1'b0;
          $display("  set %h way %0d holds %h, expected %h", set, way,
                   row[way*SF_ENTRY_W+:SF_ENTRY_DATA_W], expect_entry);
        end
      end
      check(ok, $sformatf("RAM row of set %h", set));
    end
  endtask

  // Lines that fill one set, each installed by its own lookup
  function automatic void make_set_lines(input sf_set_t set, input int unsigned count,
                                         ref line_addr_t lines[$]);
    lines.delete();
    for (int unsigned index = 0; index < count; index++) begin
      lines.push_back(make_line(set, sf_tag_t'({$urandom, index[3:0]})));
    end
  endfunction

  // Flip bits of a row as it sits in the RAM
  task automatic flip_ram(input sf_set_t set, input int unsigned first, input int unsigned second);
    logic [SF_ROW_W-1:0] row;
    row = ram_read(set);
    row[first] = ~row[first];
    if (second != first) begin
      row[second] = ~row[second];
    end
    ram_write(set, row);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------------

  // Random initial RAM, sweep length, and a request waiting from the first cycle after reset
  task automatic test_init();
    line_addr_t line;
    int id;
    $display("test_init");
    @(negedge clk);
    rst_n = 1'b0;
    clear_model();
    repeat (2) @(negedge clk);
    for (int unsigned set = 0; set < SF_SETS; set++) begin
      logic [SF_ROW_W-1:0] data;
      for (int unsigned word = 0; word < SF_ROW_W / 32; word++) begin
        data[word*32+:32] = $urandom;
      end
      ram_write(sf_set_t'(set), data);
    end
    line = make_line(sf_set_t'($urandom), sf_tag_t'($urandom));
    id = issue(line, 5'd3, REQ_READ_UNIQUE);
    sweep_cycles = 0;
    rst_n = 1'b1;
    reset_release = cycle;
    while (!dir_ing_init_done) begin
      tick();
    end
    check(sweep_cycles == SweepCycles, $sformatf("init sweep took %0d cycles", sweep_cycles));
    begin
      bit all_zero = 1'b1;
      for (int unsigned set = 0; set < SF_SETS; set++) begin
        if (ram_read(sf_set_t'(set)) != '0) begin
          all_zero = 1'b0;
        end
      end
      check(all_zero, "every row invalid after the sweep");
    end
    settle();
    check(first_accept == reset_release + SweepCycles, $sformatf(
          "first lookup taken in cycle %0d after reset, expected %0d",
          first_accept - reset_release,
          SweepCycles
          ));
    check(ref_dir.exists(line) && ref_dir[line].vec[3], "first lookup installed");
    scan_ram();
  endtask

  // A row drains while the next lookup of its set is in D1
  task automatic test_drain_in_d1();
    sf_set_t    set;
    sf_set_t    others [4];
    line_addr_t line_a;
    line_addr_t line_b;
    int         id;
    bit         seen;
    $display("test_drain_in_d1");
    do_reset(1'b0);
    set = sf_set_t'($urandom);
    for (int unsigned index = 0; index < 4; index++) begin
      others[index] = {8'(set[10:3] + 8'(index) + 8'd1), set[2:0]};
    end
    line_a = make_line(set, sf_tag_t'($urandom));
    line_b = make_line(set, sf_tag_t'($urandom));
    id = issue(line_a, 5'd1, REQ_READ_SHARED);
    for (int unsigned index = 0; index < 4; index++) begin
      id = issue(make_line(others[index], sf_tag_t'($urandom)), 5'd2, REQ_READ_SHARED);
    end
    id   = issue(line_b, 5'd4, REQ_READ_UNIQUE);
    seen = 1'b0;
    for (int unsigned wait_cycle = 0; wait_cycle < 20; wait_cycle++) begin
      sample_point();
      if (u_dut.wq_drain_valid && (u_dut.wq_drain_bank == set[2:0])
          && (u_dut.wq_drain_row == set[10:3]) && u_dut.valid_d1
          && (u_dut.lookup_d1.line_addr == line_b)) begin
        seen = 1'b1;
      end
    end
    check(seen, "row of the set drained while the next lookup of the set was in D1");
    settle();
    id = issue(line_a, 5'd6, REQ_READ_SHARED);
    settle();
    check(ref_dir.exists(line_a) && ref_dir[line_a].vec[6], "first line kept its way");
    scan_ram();
  endtask

  // The lookup ahead takes the last non-busy way in D3 while the miss behind is in D1 or D2
  task automatic test_busy_in_flight(input int unsigned gap);
    sf_set_t    set;
    line_addr_t lines     [      $];
    line_addr_t extra;
    int         ids       [SF_WAYS];
    int         id;
    bit         seen;
    bit         victim_ok;
    $display("test_busy_in_flight gap %0d", gap);
    do_reset(1'b0);
    auto_cmpl = 1'b0;
    set = sf_set_t'($urandom);
    make_set_lines(set, SF_WAYS, lines);
    for (int unsigned index = 0; index < SF_WAYS; index++) begin
      ids[index] = issue(lines[index], agent_id_t'(index), REQ_READ_SHARED);
    end
    settle(0);
    // Complete one, so exactly one way of the set is not busy
    send_cmpl(ids[7], cycle);
    tick(4);
    id = issue(lines[7], 5'd9, REQ_READ_UNIQUE);
    for (int unsigned index = 0; index < gap; index++) begin
      id = issue(make_line(set ^ 11'h010, sf_tag_t'($urandom)), 5'd1, REQ_READ_SHARED);
    end
    extra = make_line(set, sf_tag_t'($urandom));
    id = issue(extra, 5'd2, REQ_READ_SHARED);
    seen = 1'b0;
    victim_ok = 1'b1;
    for (int unsigned wait_cycle = 0; wait_cycle < 20; wait_cycle++) begin
      sample_point();
      if (u_dut.valid_d2 && (u_dut.lookup_d2.line_addr == extra)) begin
        seen = 1'b1;
        victim_ok = !u_dut.victim_valid_d2;
      end
    end
    check(seen && victim_ok, "no victim while every way of the set is busy");
    check(park_count == 1, $sformatf("miss in a busy full set parked %0d times", park_count));
    auto_cmpl = 1'b1;
  endtask

  // Single-bit errors placed in the RAM are corrected, rewritten and logged
  task automatic test_ce();
    sf_set_t    set;
    line_addr_t lines[$];
    int         id;
    $display("test_ce");
    do_reset(1'b0);
    set = sf_set_t'($urandom);
    make_set_lines(set, 4, lines);
    foreach (lines[index]) begin
      id = issue(lines[index], agent_id_t'(index), REQ_READ_SHARED);
    end
    settle();

    // Data bit of way 1, then a check bit of way 2, then the row metadata
    for (int unsigned round = 0; round < 3; round++) begin
      int unsigned position;
      position = (round == 0) ? SF_ENTRY_W + 5 : (round == 1) ? 2 * SF_ENTRY_W + SF_ENTRY_DATA_W + 2
          : MetaLsb + 3;
      flip_ram(set, position, position);
      ce_plant[set] = 1'b1;
      id = issue(lines[round], agent_id_t'(8 + round), REQ_READ_SHARED);
      settle();
      check(!ce_plant.exists(set), "single-bit error reported");
      scan_ram();
    end

    // The rewritten row reads back clean
    id = issue(lines[3], 5'd12, REQ_READ_SHARED);
    settle();
    check(ce_count == 3, $sformatf("%0d single-bit errors logged, expected 3", ce_count));
  endtask

  // A parking lookup still rewrites a row it found with a single-bit error
  task automatic test_ce_on_park();
    sf_set_t    set;
    line_addr_t lines[$];
    int         id;
    $display("test_ce_on_park");
    do_reset(1'b0);
    set = sf_set_t'($urandom);
    make_set_lines(set, SF_WAYS + 1, lines);
    for (int unsigned index = 0; index < SF_WAYS; index++) begin
      id = issue(lines[index], agent_id_t'(index), REQ_READ_SHARED);
    end
    settle();
    flip_ram(set, 4 * SF_ENTRY_W + 9, 4 * SF_ENTRY_W + 9);
    ce_plant[set] = 1'b1;
    id = issue(lines[SF_WAYS], 5'd13, REQ_READ_SHARED);
    settle(1);
    check(park_count == 1 && !ce_plant.exists(set), "parked lookup logged the error");
    scan_ram();
  endtask

  // Double-bit errors: holders unknown, the way lost, the set degraded
  task automatic test_ue();
    sf_set_t    set;
    sf_set_t    meta_set;
    line_addr_t lines     [$];
    line_addr_t meta_lines[$];
    int         id;
    $display("test_ue");
    do_reset(1'b0);
    set = sf_set_t'($urandom);
    meta_set = set ^ 11'h100;
    make_set_lines(set, 4, lines);
    make_set_lines(meta_set, 2, meta_lines);
    foreach (lines[index]) begin
      id = issue(lines[index], agent_id_t'(index), REQ_READ_UNIQUE);
    end
    foreach (meta_lines[index]) begin
      id = issue(meta_lines[index], agent_id_t'(index), REQ_READ_SHARED);
    end
    settle();

    // Way 2 of the set: a hit elsewhere in the set reports holders unknown
    flip_ram(set, 2 * SF_ENTRY_W + 3, 2 * SF_ENTRY_W + 30);
    ue_plant[set] = 2;
    id = issue(lines[0], 5'd7, REQ_READ_SHARED);
    settle();
    check(ue_count == 1 && !ue_plant.exists(set), "double-bit error reported");
    scan_ram();

    // The lost line misses in a degraded set, a line that is still listed hits normally
    id = issue(lines[2], 5'd8, REQ_READ_SHARED);
    settle();
    id = issue(lines[1], 5'd9, REQ_READ_SHARED);
    settle();
    scan_ram();

    // Row metadata
    flip_ram(meta_set, MetaLsb + 1, MetaLsb + 6);
    ue_plant[meta_set] = SF_WAYS;
    id = issue(meta_lines[1], 5'd10, REQ_READ_UNIQUE);
    settle();
    check(ue_count == 2, "metadata double-bit error reported");
    scan_ram();
  endtask

  // Register injection flips bits of the next row written
  task automatic test_inject();
    sf_set_t    set;
    line_addr_t lines[$];
    int         id;
    $display("test_inject");
    do_reset(1'b0);
    set = sf_set_t'($urandom);
    make_set_lines(set, 3, lines);
    foreach (lines[index]) begin
      id = issue(lines[index], agent_id_t'(index), REQ_READ_SHARED);
    end
    settle();

    @(negedge clk);
    cfg.inject_ce = 1'b1;
    @(negedge clk);
    cfg.inject_ce = 1'b0;
    tick();
    id = issue(lines[1], 5'd5, REQ_READ_SHARED);
    settle();
    ce_plant[set] = 1'b1;
    id = issue(lines[2], 5'd6, REQ_READ_SHARED);
    settle();
    check(ce_count == 1 && !ce_plant.exists(set), "injected single-bit error found");

    @(negedge clk);
    cfg.inject_ue = 1'b1;
    @(negedge clk);
    cfg.inject_ue = 1'b0;
    tick();
    id = issue(lines[2], 5'd7, REQ_READ_SHARED);
    settle();
    ue_plant[set] = 0;
    id = issue(lines[1], 5'd8, REQ_READ_SHARED);
    settle();
    check(ue_count == 1 && !ue_plant.exists(set), "injected double-bit error found");
    scan_ram();
  endtask

  // Parking, parking behind, and replay on a completion in the set
  task automatic test_park();
    sf_set_t    set;
    line_addr_t lines[      $];
    int         ids  [SF_WAYS];
    int         id;
    $display("test_park");
    do_reset(1'b0);
    auto_cmpl = 1'b0;
    set = sf_set_t'($urandom);
    make_set_lines(set, SF_WAYS + 2, lines);
    for (int unsigned index = 0; index < SF_WAYS; index++) begin
      ids[index] = issue(lines[index], agent_id_t'(index), REQ_READ_SHARED);
    end
    settle();
    id = issue(lines[SF_WAYS], 5'd1, REQ_READ_SHARED);
    tick(10);
    id = issue(lines[SF_WAYS+1], 5'd2, REQ_READ_SHARED);
    tick(10);
    check(park_count == 2, $sformatf("two misses in a full set parked %0d times", park_count));

    // Only the older one is woken and replays
    send_cmpl(ids[0], cycle);
    tick(20);
    check(park_count == 3, $sformatf("completion replayed %0d lookups", park_count - 2));

    // A hit in the set still goes through
    send_cmpl(ids[5], cycle);
    tick(20);
    id = issue(lines[5], 5'd3, REQ_READ_UNIQUE);
    settle(2);
    check(park_count == 4 && open_count() == 2, "hit passed the parked lookups");
    auto_cmpl = 1'b1;
  endtask

  // A completion while the parking lookup is in D0 to D3 or later is never lost
  task automatic test_wake_window(input int unsigned offset);
    sf_set_t    set;
    line_addr_t lines [      $];
    int         ids   [SF_WAYS];
    int         id;
    longint     start;
    $display("test_wake_window offset %0d", offset);
    do_reset(1'b0);
    auto_cmpl = 1'b0;
    set = sf_set_t'($urandom);
    make_set_lines(set, SF_WAYS + 1, lines);
    for (int unsigned index = 0; index < SF_WAYS; index++) begin
      ids[index] = issue(lines[index], agent_id_t'(index), REQ_READ_SHARED);
    end
    settle();
    start = cycle;
    id = issue(lines[SF_WAYS], 5'd4, REQ_READ_SHARED);
    send_cmpl(ids[3], start + offset);
    tick(20);
    check(open_accept[id] == start, "parking lookup taken at once");
    // Seen before its busy compare, the completion needs no wake-up; any later one replays it
    check(park_count == ((offset == 0) ? 1 : 2), $sformatf(
          "completion %0d cycles after D0 gave %0d parks", offset, park_count));
    auto_cmpl = 1'b1;
  endtask

  // A way freed by an uncorrectable error goes to the oldest parked lookup, then the next wakes
  task automatic test_park_release();
    sf_set_t    set;
    line_addr_t lines  [      $];
    int         ids    [SF_WAYS];
    int         first;
    int         second;
    int         id;
    $display("test_park_release");
    do_reset(1'b0);
    set = sf_set_t'($urandom);
    make_set_lines(set, SF_WAYS + 2, lines);
    for (int unsigned index = 0; index < SF_WAYS; index++) begin
      ids[index] = issue(lines[index], agent_id_t'(index), REQ_READ_SHARED);
    end
    settle();
    first = issue(lines[SF_WAYS], 5'd1, REQ_READ_SHARED);
    tick(8);
    second = issue(lines[SF_WAYS+1], 5'd2, REQ_READ_UNIQUE);
    tick(10);
    check(park_count == 2, "both parked");

    // No completions from here, so only the commit of the first can wake the second
    auto_cmpl = 1'b0;
    flip_ram(set, 5 * SF_ENTRY_W + 1, 5 * SF_ENTRY_W + 2);
    ue_plant[set] = 5;
    id = issue(lines[3], 5'd3, REQ_READ_SHARED);
    tick(30);
    check(!open_valid[first], "oldest parked lookup took the freed way");
    check(open_valid[second] && park_count == 3, $sformatf(
          "next parked lookup woke and parked again (open %0d, %0d parks)",
          open_valid[second],
          park_count
          ));
    settle(1);
    scan_ram();
    auto_cmpl = 1'b1;
  endtask

  // Random traffic over a few sets, biased to one set and one bank back to back
  task automatic test_random(input int unsigned lookups, input int unsigned num_sets);
    sf_set_t    sets[$];
    line_addr_t pool[$];
    sf_set_t    last_set;
    int unsigned issued;
    int unsigned parks_before;
    $display("test_random %0d lookups over %0d sets", lookups, num_sets);
    stall_random = 1'b1;
    sets.delete();
    do begin
      last_set = sf_set_t'($urandom);
    end while (ref_sets.exists(
        last_set
    ));
    sets.push_back(last_set);
    for (int unsigned index = 1; index < num_sets; index++) begin
      sf_set_t candidate;
      // Half of the sets share the first set's bank
      bit fresh;
      do begin
        candidate = sf_set_t'($urandom);
        if (index % 2 == 1) begin
          candidate[2:0] = sets[0][2:0];
        end
        fresh = !ref_sets.exists(candidate);
        foreach (sets[other]) begin
          fresh = fresh && (sets[other] != candidate);
        end
      end while (!fresh);
      sets.push_back(candidate);
    end
    pool.delete();
    foreach (sets[index]) begin
      line_addr_t lines[$];
      make_set_lines(sets[index], SF_WAYS, lines);
      foreach (lines[line]) begin
        pool.push_back(lines[line]);
      end
    end
    parks_before = park_count;
    issued = 0;
    last_set = sets[0];
    while (issued < lookups) begin
      if ((drv_q.size() == 0) && ($urandom_range(99, 0) < 85)) begin
        line_addr_t choice;
        bit found;
        found = 1'b0;
        // Prefer a free line of the last set, else any free line
        if ($urandom_range(1, 0) == 1) begin
          for (int unsigned attempt = 0; attempt < 8 && !found; attempt++) begin
            choice = pool[$urandom_range(pool.size()-1, 0)];
            found  = (tb_set_of(choice) == last_set) && !line_open.exists(choice);
          end
        end
        for (int unsigned attempt = 0; attempt < 16 && !found; attempt++) begin
          choice = pool[$urandom_range(pool.size()-1, 0)];
          found  = !line_open.exists(choice);
        end
        if (found) begin
          agent_id_t agent;
          agent = ($urandom_range(49, 0) == 0) ? agent_id_t'(16 + $urandom_range(1, 0)) :
              agent_id_t'($urandom_range(15, 0));
          if (issue(choice, agent, random_read()) >= 0) begin
            issued++;
            last_set = tb_set_of(choice);
          end
        end
      end
      tick();
    end
    stall_random = 1'b0;
    settle();
    check(park_count == parks_before, "no lookup parked in sets that never overflow");
    scan_ram();
  endtask

  // Lookup rate with a lookup offered every cycle to random sets
  task automatic test_rate(input int unsigned lookups, input bit one_bank);
    int unsigned issued;
    int unsigned accepted_before;
    longint      start;
    real         rate;
    $display("test_rate %0d lookups%s", lookups, one_bank ? " to one bank" : "");
    do_reset(1'b0);
    cmpl_delay_max = 10;
    issued = 0;
    accepted_before = accept_count;
    start = cycle;
    while (issued < lookups) begin
      while ((drv_q.size() < 2) && (issued < lookups)) begin
        sf_set_t set;
        set = sf_set_t'($urandom);
        if (one_bank) begin
          set[2:0] = 3'd5;
        end
        if (issue(
                make_line(
                    set, sf_tag_t'($urandom)
                ),
                agent_id_t'($urandom_range(
                    15, 0
                )),
                random_read()
            ) < 0) begin
          break;
        end
        issued++;
      end
      tick();
    end
    while (drv_q.size() > 0) begin
      tick();
    end
    rate = real'(accept_count - accepted_before) / real'(cycle - start);
    $display("  %0d lookups in %0d cycles, %.3f per cycle", accept_count - accepted_before,
             cycle - start, rate);
    if (!one_bank) begin
      check(rate >= 0.95, $sformatf("lookup rate %.3f per cycle below 0.95", rate));
    end
    settle();
    cmpl_delay_max = 20;
  endtask

  // Reset in the middle of random traffic, then traffic again
  task automatic test_reset_in_traffic();
    line_addr_t pool[$];
    $display("test_reset_in_traffic");
    do_reset(1'b0);
    make_set_lines(sf_set_t'($urandom), SF_WAYS, pool);
    for (int unsigned step = 0; step < 60; step++) begin
      if (drv_q.size() == 0) begin
        line_addr_t choice;
        choice = pool[$urandom_range(pool.size()-1, 0)];
        if (!line_open.exists(choice)) begin
          void'(issue(choice, agent_id_t'($urandom_range(15, 0)), random_read()));
        end
      end
      tick();
    end
    check(open_count() > 0 || cmpl_q.size() > 0, "traffic in flight at the reset");
    do_reset(1'b0);
    check(!dir_res_valid, "no result after the reset");
    test_random(300, 3);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    rst_n = 1'b0;
    cfg = '0;
    trk_dir_req_valid = 1'b0;
    trk_dir_req = '0;
    trk_dir_cmpl_valid = 1'b0;
    trk_dir_cmpl_id = '0;

    test_init();
    test_drain_in_d1();
    test_busy_in_flight(0);
    test_busy_in_flight(1);
    test_ce();
    test_ce_on_park();
    test_ue();
    test_inject();
    test_park();
    for (int unsigned offset = 0; offset <= 5; offset++) begin
      test_wake_window(offset);
    end
    test_park_release();
    do_reset(1'b1);
    test_random(4000, 6);
    test_random(4000, 2);
    do_reset(1'b0);
    test_random(4000, 10);
    test_rate(3000, 1'b0);
    test_rate(1000, 1'b1);
    test_reset_in_traffic();

    $display("dir_pipe: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "dir_pipe failed");
    end
    $finish;
  end

  initial begin
    #(64'd1000000000);
    $display("dir_pipe: %0d passed, %0d failed (timeout)", passed, failed + 1);
    $fatal(1, "dir_pipe timed out");
  end

endmodule
