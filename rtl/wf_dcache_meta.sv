// MD metadata table: the directory state that memory returns for each tracker entry's read.
// A directory-cache miss that has no state yet waits here, keeping its read, and replays into
// D0 once the metadata of that read is in. A provisional install waits here too, and a clean I
// word from its line read confirms it instead of a replay. A head with no read of its own first
// asks the tracker to issue its line read, and gets a metadata-only read from here when the
// tracker declines. Metadata is kept only until its entry commits, so nothing carries over from
// one use of a tracker entry to the next. Metadata and waiting requests are kept in two register
// files, read one cycle ahead of their use, with five interleaved parity bits per row. A state
// row that fails its check counts as uncorrectable metadata, and a waiting request whose row
// fails is handed back to the tracker to be issued again.
module wf_dcache_meta
  import wf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Speculative reads the memory interface accepts from the tracker, and their ends
    input logic    trk_rd_fire,
    input trk_id_t trk_rd_id,
    input logic    trk_rd_done_valid,
    input trk_id_t trk_rd_done_id,

    input logic      mem_meta_valid,
    input mem_meta_t mem_meta,

    // Software-injected errors: the next metadata word that arrives, and check bits of the next
    // state row and waiting-request row written
    input logic inject_ue,
    input logic inject_state,
    input logic inject_wait,

    input logic    commit_valid,
    input trk_id_t commit_id,
    input logic    cmpl_valid,
    input trk_id_t cmpl_id,

    // Entries of the line a writeback was created for, whose metadata may be older than it
    input trk_vec_t kill,

    // The lookup's metadata is read in D0 and used in D1
    input  logic     look_rd_valid,
    input  trk_id_t  look_rd_id,
    input  trk_id_t  look_id,
    output logic     look_valid,
    output md_meta_t look_meta,
    output logic     look_ce,
    output logic     look_bad,
    output logic     look_row_err,
    output logic     look_rd_open,
    output logic     look_own_prov,

    input logic        wait_valid,
    input logic        wait_prov,
    input dir_lookup_t wait_lookup,

    output logic    confirm_valid,
    output trk_id_t confirm_id,

    // Line read of a waiting head, issued by the tracker when it takes the request
    output logic    dir_trk_rd_valid,
    output trk_id_t dir_trk_rd_id,
    input  logic    trk_dir_rd_taken,

    output logic        replay_valid,
    output dir_lookup_t replay_lookup,
    input  logic        replay_take,
    output logic        replay_fail,

    output logic        dir_mem_rd_valid,
    output mem_rd_req_t dir_mem_rd,
    input  logic        mem_dir_rd_ready,

    // Waiting lookups whose row failed, to be issued again by the tracker
    input  logic     reissue_busy,
    output logic     reissue_valid,
    output trk_id_t  reissue_id,
    output err_evt_t ras_err
);

  localparam int unsigned RF_W = 64;
  localparam int unsigned CHECK_W = 5;

  typedef struct packed {
    logic     bad;
    logic     ce;
    md_meta_t state;
  } stored_meta_t;

  typedef struct packed {
    req_opcode_e opcode;
    agent_id_t   req_agent;
    agent_txn_t  req_txn;
    line_addr_t  line_addr;
  } wait_payload_t;

  localparam int unsigned STORED_W = $bits(stored_meta_t);
  localparam int unsigned PAYLOAD_W = $bits(wait_payload_t);
  localparam int unsigned STATE_ROW_W = STORED_W + CHECK_W;

  // Column c of a row belongs to check group c modulo CHECK_W, and each group has even parity.
  // The check bits sit just above the data, so any CHECK_W adjacent columns, check bits included,
  // hold one bit of every group and an upset of up to CHECK_W adjacent bits is seen.
  function automatic logic [CHECK_W-1:0] group_parity(logic [RF_W-1:0] row);
    logic [CHECK_W-1:0] parity;
    parity = '0;
    for (int unsigned column = 0; column < RF_W; column++) begin
      parity[column%CHECK_W] = parity[column%CHECK_W] ^ row[column];
    end
    return parity;
  endfunction

  function automatic logic [RF_W-1:0] with_check(logic [RF_W-1:0] data, int unsigned check_at);
    logic [CHECK_W-1:0] parity;
    logic [   RF_W-1:0] row;
    parity = group_parity(data);
    row = data;
    for (int unsigned column = check_at; column < check_at + CHECK_W; column++) begin
      row[column] = parity[column%CHECK_W];
    end
    return row;
  endfunction

  trk_vec_t                   rd_open_q;
  trk_vec_t                   own_open_q;
  trk_vec_t                   need_read_q;
  trk_vec_t                   have_q;
  trk_vec_t                   wait_q;
  trk_vec_t                   replayed_q;
  trk_vec_t                   committed_q;
  trk_vec_t                   cmpl_seen_q;
  trk_vec_t                   asked_q;
  trk_vec_t                   kill_q;
  trk_vec_t                   ask;
  trk_vec_t                   prov_q;
  trk_vec_t                   clean_q;

  // Register files
  logic                       meta_wr_en;
  stored_meta_t               meta_wr;
  logic          [  RF_W-1:0] meta_wr_row;
  logic          [  RF_W-1:0] meta_wr_flip;
  logic          [  RF_W-1:0] meta_rd_row;
  logic                       state_armed_q;
  logic                       state_inject_take;
  logic          [  RF_W-1:0] meta_rd_data;
  stored_meta_t               meta_rd;
  logic                       meta_bypass_q;
  stored_meta_t               meta_bypass_data_q;
  stored_meta_t               look_stored;
  wait_payload_t              payload_wr;
  logic          [  RF_W-1:0] payload_wr_row;
  logic          [  RF_W-1:0] payload_wr_flip;
  logic                       wait_armed_q;
  logic                       wait_inject_take;
  logic                       payload_rd_en;
  trk_id_t                    payload_rd_id;
  logic          [  RF_W-1:0] payload_rd_data;
  wait_payload_t              payload_rd;
  logic                       payload_bad;

  // Arrival register and decode. Read ends are delayed with it, so an end never runs ahead of
  // the metadata of its read.
  logic                       arrive_q;
  logic                       done_q;
  trk_id_t                    done_id_q;
  mem_meta_t                  arrive_meta_q;
  md_meta_t                   arrive_state;
  logic                       arrive_ce;
  logic                       arrive_ue;
  logic                       inject_armed_q;
  logic          [META_W-1:0] inject_flip;
  logic                       arrive_clean;

  trk_vec_t                   confirm_ready;
  trk_vec_t                   confirm_grant;
  logic                       confirm_grant_valid;
  trk_id_t                    confirm_grant_id;
  logic                       confirm_valid_q;
  trk_id_t                    confirm_id_q;

  trk_vec_t                   ready;
  trk_vec_t                   replay_grant;
  logic                       replay_grant_valid;
  trk_id_t                    replay_grant_id;
  logic                       replay_load;
  logic                       replay_valid_q;
  logic                       replay_valid_n;
  logic                       replay_shown_q;
  trk_id_t                    replay_id_q;

  trk_vec_t                   read_grant;
  logic                       read_grant_valid;
  trk_id_t                    read_grant_id;
  logic                       read_load;
  logic                       read_fetch_q;
  trk_id_t                    read_fetch_id_q;
  logic                       read_valid_q;
  mem_rd_req_t                read_q;

  // Rows that failed their check, on their way back to the tracker
  logic                       replay_fail_q;
  trk_id_t                    replay_fail_id_q;
  logic                       read_fail_q;
  logic                       pend_valid_q;
  logic                       pend_valid_n;
  trk_id_t                    pend_id_q;
  logic                       pend_go;
  logic                       pend_load;
  logic                       read_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_q <= 1'b0;
      done_q   <= 1'b0;
    end else begin
      arrive_q <= mem_meta_valid;
      done_q   <= trk_rd_done_valid;
    end
  end

  // A word that arrives the cycle after a writeback of its line left memory before that write,
  // and the memory interface marks it stale only from the next cycle on, so the kill is also
  // applied to it one cycle late
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_q <= '0;
    end else begin
      kill_q <= kill;
    end
  end

  always_ff @(posedge clk) begin
    if (mem_meta_valid) begin
      arrive_meta_q <= mem_meta;
    end
    if (trk_rd_done_valid) begin
      done_id_q <= trk_rd_done_id;
    end
  end

  // Injection stays armed until a word arrives. Two flipped data bits leave the parity even, so
  // the decoder sees an uncorrectable word.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_armed_q <= 1'b0;
    end else if (inject_ue || arrive_q) begin
      inject_armed_q <= inject_ue;
    end
  end

  assign inject_flip = (arrive_q && inject_armed_q) ? META_W'(2'b11) : '0;

  wf_secded_dec #(
      .DATA_W(META_DATA_W)
  ) u_meta_dec (
      .code_in   (arrive_meta_q.meta ^ inject_flip),
      .data_out  (arrive_state),
      .single_err(arrive_ce),
      .double_err(arrive_ue)
  );

  // A word that can confirm a provisional install: from the entry's line read, with no read
  // error and no bit corrected, saying I. A corrected word replays, so that the replay's commit
  // logs the correction, and so does a word whose state row takes an injected error.
  assign arrive_clean = !arrive_meta_q.meta_only && !arrive_meta_q.err && !arrive_ue && !arrive_ce
      && (arrive_state.state == DIR_I) && (arrive_state.vec == '0) && !state_inject_take;

  // Entries
  for (genvar entry = 0; entry < TRK_ENTRIES; entry++) begin : g_entry
    logic here_commit;
    logic here_confirm;
    logic here_end;
    logic here_cmpl;
    logic here_spec;
    logic here_done;
    logic here_arrive;
    logic here_own;
    logic here_use;
    logic here_wait;
    logic here_issue;
    logic here_pick;
    logic here_kill;
    logic here_drop;
    logic arrive_kill;
    logic rd_open_n;
    logic own_open_n;
    logic have_n;
    logic no_read;
    logic asked_n;

    assign here_commit = commit_valid && (commit_id == TRK_ID_W'(entry));
    assign here_confirm = confirm_grant_valid && confirm_grant[entry];
    assign here_end = here_commit || here_confirm;
    assign here_cmpl = cmpl_valid && (cmpl_id == TRK_ID_W'(entry));
    assign here_spec = trk_rd_fire && (trk_rd_id == TRK_ID_W'(entry));
    assign here_done = done_q && (done_id_q == TRK_ID_W'(entry));
    assign here_arrive = arrive_q && (arrive_meta_q.trk_id == TRK_ID_W'(entry));
    assign here_own = here_arrive && arrive_meta_q.meta_only;
    assign here_use = here_arrive && !arrive_meta_q.stale && !committed_q[entry];
    assign here_wait = wait_valid && (wait_lookup.trk_id == TRK_ID_W'(entry));
    assign here_issue = read_load && read_grant[entry];
    assign here_pick = replay_load && replay_grant[entry];
    assign here_kill = kill[entry] && !wait_q[entry];
    assign here_drop = read_drop && (read_fetch_id_q == TRK_ID_W'(entry));
    assign arrive_kill = here_kill || (kill_q[entry] && !wait_q[entry]);

    // Open reads after this cycle's returns
    assign rd_open_n = (rd_open_q[entry] && !here_done && !(here_arrive && !here_own)) || here_spec;
    assign own_open_n = (own_open_q[entry] && !here_own && !here_drop) || here_issue;
    assign have_n = (have_q[entry] && !here_kill) || (here_use && !arrive_kill);
    assign no_read = !have_n && !rd_open_n && !own_open_n && !need_read_q[entry];

    // A read the tracker took counts as open until it goes out. A writeback of the line gives
    // the claim up and the entry falls back to reading on its own. The claimed read still goes
    // out behind the writeback, and the first usable metadata decides.
    assign ask[entry] = here_wait && no_read && !asked_q[entry];
    assign asked_n = ((asked_q[entry] && !here_spec) || (ask[entry] && trk_dir_rd_taken))
        && !kill[entry] && !here_end;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_open_q[entry]   <= 1'b0;
        own_open_q[entry]  <= 1'b0;
        need_read_q[entry] <= 1'b0;
        have_q[entry]      <= 1'b0;
        wait_q[entry]      <= 1'b0;
        replayed_q[entry]  <= 1'b0;
        committed_q[entry] <= 1'b0;
        cmpl_seen_q[entry] <= 1'b0;
        asked_q[entry]     <= 1'b0;
        prov_q[entry]      <= 1'b0;
        clean_q[entry]     <= 1'b0;
      end else begin
        rd_open_q[entry] <= rd_open_n;
        asked_q[entry] <= asked_n;

        // A waiting lookup whose reads all ended without usable metadata reads on its own. Its
        // read counts as open only once it is issued, because the entry can still commit before
        // then on a read it had given up (a claimed read that a writeback released), and a read
        // that never goes out would keep the entry from its next use. A read whose request row
        // failed is not issued, and its lookup leaves to be issued again by the tracker.
        own_open_q[entry] <= own_open_n;
        if (here_end || here_issue || here_drop) begin
          need_read_q[entry] <= 1'b0;
        end else if ((here_wait || wait_q[entry]) && no_read && !asked_n) begin
          need_read_q[entry] <= 1'b1;
        end

        if (here_end) begin
          have_q[entry] <= 1'b0;
        end else begin
          have_q[entry] <= have_n;
        end

        // The provisional way stays until the entry commits, also across a drop and reissue. A
        // writeback of the line made before the word arrives leaves the word stale, and one made
        // with or after it takes the confirmation away. A later word replaces an earlier one, as
        // in the register file.
        if (here_end) begin
          prov_q[entry] <= 1'b0;
        end else if (here_wait && wait_prov) begin
          prov_q[entry] <= 1'b1;
        end

        if (here_end || kill[entry] || kill_q[entry]) begin
          clean_q[entry] <= 1'b0;
        end else if (here_use) begin
          clean_q[entry] <= arrive_clean;
        end

        if (here_end || here_drop) begin
          wait_q[entry]     <= 1'b0;
          replayed_q[entry] <= 1'b0;
        end else if (here_wait) begin
          wait_q[entry]     <= 1'b1;
          replayed_q[entry] <= 1'b0;
        end else if (here_pick) begin
          replayed_q[entry] <= 1'b1;
        end

        // The entry's reads of this use must all end before the next use begins
        if (here_end) begin
          committed_q[entry] <= 1'b1;
          cmpl_seen_q[entry] <= 1'b0;
        end else if (committed_q[entry] && (cmpl_seen_q[entry] || here_cmpl) && !rd_open_n
                     && !own_open_n) begin
          committed_q[entry] <= 1'b0;
          cmpl_seen_q[entry] <= 1'b0;
        end else if (committed_q[entry] && here_cmpl) begin
          cmpl_seen_q[entry] <= 1'b1;
        end
      end
    end

    assign confirm_ready[entry] = wait_q[entry] && have_q[entry] && !replayed_q[entry]
        && prov_q[entry] && clean_q[entry];
    assign ready[entry] = wait_q[entry] && have_q[entry] && !replayed_q[entry]
        && !(prov_q[entry] && clean_q[entry]);
  end

  // Lookup flags in D1 for the provisional install
  assign look_rd_open  = rd_open_q[look_id];
  assign look_own_prov = prov_q[look_id];

  // Confirmations, one per cycle, each the commit of its entry
  wf_trk_pick #(
      .N(TRK_ENTRIES)
  ) u_confirm_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (confirm_ready),
      .advance    (confirm_grant_valid),
      .grant      (confirm_grant),
      .grant_valid(confirm_grant_valid),
      .grant_id   (confirm_grant_id)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      confirm_valid_q <= 1'b0;
    end else begin
      confirm_valid_q <= confirm_grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (confirm_grant_valid) begin
      confirm_id_q <= confirm_grant_id;
    end
  end

  assign confirm_valid = confirm_valid_q;
  assign confirm_id = confirm_id_q;

  // At most one lookup waits per cycle, so the ask names the waiting entry
  assign dir_trk_rd_valid = (ask != '0);
  assign dir_trk_rd_id = wait_lookup.trk_id;

  // Metadata of the entries. The lookup's row is read in D0, before this cycle's arrival is
  // written, so an arrival for the same entry is carried beside the register file into D1.
  assign meta_wr_en = arrive_q && !arrive_meta_q.stale && !committed_q[arrive_meta_q.trk_id];
  assign meta_wr = '{bad: arrive_meta_q.err || arrive_ue, ce: arrive_ce, state: arrive_state};

  // Injection inverts the first check bit of the next state row written
  assign state_inject_take = meta_wr_en && (state_armed_q || inject_state);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_armed_q <= 1'b0;
    end else begin
      state_armed_q <= (state_armed_q || inject_state) && !meta_wr_en;
    end
  end

  assign meta_wr_flip = state_inject_take ? RF_W'(1) << STORED_W : '0;
  assign meta_wr_row  = with_check(RF_W'(meta_wr), STORED_W) ^ meta_wr_flip;

  wf_rf_128x64 #(
      .ROWS(TRK_ENTRIES)
  ) u_meta_rf (
      .clk    (clk),
      .rd_en  (look_rd_valid),
      .rd_addr(look_rd_id),
      .rd_data(meta_rd_data),
      .wr_en  (meta_wr_en),
      .wr_addr(arrive_meta_q.trk_id),
      .wr_data(meta_wr_row),
      .wr_mask('1)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_bypass_q <= 1'b0;
    end else if (look_rd_valid) begin
      meta_bypass_q <= meta_wr_en && (arrive_meta_q.trk_id == look_rd_id);
    end
  end

  always_ff @(posedge clk) begin
    if (look_rd_valid && meta_wr_en) begin
      meta_bypass_data_q <= meta_wr;
    end
  end

  // Lookup in D1. Only a row read from the register file is checked, and a row that fails is
  // taken as uncorrectable metadata, with no correction logged. The check feeds D2 flops only.
  assign meta_rd = meta_rd_data[STORED_W-1:0];
  assign look_stored = meta_bypass_q ? meta_bypass_data_q : meta_rd;
  assign meta_rd_row = RF_W'(meta_rd_data[STATE_ROW_W-1:0]);
  assign look_row_err = !meta_bypass_q && (group_parity(meta_rd_row) != '0);
  assign look_valid = have_q[look_id];
  assign look_meta = look_stored.state;
  assign look_bad = look_stored.bad || look_row_err;
  assign look_ce = look_stored.ce && !look_row_err;

  // Requests of waiting lookups, written when they start to wait. The read port serves the
  // replay, whose lookup is the read data itself, and the metadata-only reads, which copy the
  // line out. The replay's data must hold until D0 takes it, so a metadata-only read uses the
  // port only while no replay is held.
  assign payload_wr = '{
          opcode: wait_lookup.opcode,
          req_agent: wait_lookup.req_agent,
          req_txn: wait_lookup.req_txn,
          line_addr: wait_lookup.line_addr
      };

  // Injection inverts the first check bit of the next waiting-request row written
  assign wait_inject_take = wait_valid && (wait_armed_q || inject_wait);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_armed_q <= 1'b0;
    end else begin
      wait_armed_q <= (wait_armed_q || inject_wait) && !wait_valid;
    end
  end

  assign payload_wr_flip = wait_inject_take ? RF_W'(1) << PAYLOAD_W : '0;
  assign payload_wr_row  = with_check(RF_W'(payload_wr), PAYLOAD_W) ^ payload_wr_flip;

  wf_rf_128x64 #(
      .ROWS(TRK_ENTRIES)
  ) u_payload_rf (
      .clk    (clk),
      .rd_en  (payload_rd_en),
      .rd_addr(payload_rd_id),
      .rd_data(payload_rd_data),
      .wr_en  (wait_valid),
      .wr_addr(wait_lookup.trk_id),
      .wr_data(payload_wr_row),
      .wr_mask('1)
  );

  assign payload_rd = payload_rd_data[PAYLOAD_W-1:0];
  assign payload_bad = (group_parity(payload_rd_data) != '0);
  assign payload_rd_en = replay_load || read_load;
  assign payload_rd_id = replay_load ? replay_grant_id : read_grant_id;

  // Replay register toward D0
  wf_trk_pick #(
      .N(TRK_ENTRIES)
  ) u_replay_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (ready),
      .advance    (replay_load),
      .grant      (replay_grant),
      .grant_valid(replay_grant_valid),
      .grant_id   (replay_grant_id)
  );

  assign replay_load = replay_grant_valid && (!replay_valid_q || replay_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_valid_q <= 1'b0;
    end else if (replay_load) begin
      replay_valid_q <= 1'b1;
    end else if (replay_take) begin
      replay_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (replay_load) begin
      replay_id_q <= replay_grant_id;
    end
  end

  // A held replay waits while a failed row is on its way back to the tracker, so a failed
  // replay always finds the way back free. The condition is kept in a flop of its own to leave
  // the D0 select as short as before.
  assign replay_valid_n = replay_load || (replay_valid_q && !replay_take);
  assign pend_valid_n   = pend_load || (pend_valid_q && !pend_go);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_shown_q <= 1'b0;
    end else begin
      replay_shown_q <= replay_valid_n && !pend_valid_n && !(replay_take && payload_bad);
    end
  end

  assign replay_valid = replay_shown_q;
  assign replay_lookup = '{
          trk_id: replay_id_q,
          opcode: payload_rd.opcode,
          req_agent: payload_rd.req_agent,
          req_txn: payload_rd.req_txn,
          line_addr: payload_rd.line_addr
      };

  // Metadata-only reads of heads without a read
  wf_trk_pick #(
      .N(TRK_ENTRIES)
  ) u_read_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (need_read_q),
      .advance    (read_load),
      .grant      (read_grant),
      .grant_valid(read_grant_valid),
      .grant_id   (read_grant_id)
  );

  // One metadata-only read at a time: its line is fetched, then copied into the request
  assign read_load = read_grant_valid && !replay_load && !(replay_valid_q && !replay_take)
      && !read_fetch_q && !read_valid_q && !read_fail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_fetch_q <= 1'b0;
      read_valid_q <= 1'b0;
      read_fail_q  <= 1'b0;
    end else begin
      read_fetch_q <= read_load;
      if (read_fetch_q && !payload_bad) begin
        read_valid_q <= 1'b1;
      end else if (mem_dir_rd_ready) begin
        read_valid_q <= 1'b0;
      end
      if (read_fetch_q && payload_bad) begin
        read_fail_q <= 1'b1;
      end else if (read_drop) begin
        read_fail_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_load) begin
      read_fetch_id_q <= read_grant_id;
    end
    if (read_fetch_q) begin
      read_q <= '{
          trk_id: read_fetch_id_q,
          line_addr: payload_rd.line_addr,
          spec: 1'b0,
          meta_only: 1'b1
      };
    end
  end

  assign dir_mem_rd_valid = read_valid_q;
  assign dir_mem_rd = read_q;

  // Failed rows. The check of a replay's row runs beside D0 and its result is registered, so
  // the failed lookup is dropped in D1. A failed metadata-only read is not issued. Either
  // lookup goes back to the tracker, one per cycle and after any park table drop, and the
  // failed replay goes first because it cannot wait.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_fail_q <= 1'b0;
    end else begin
      replay_fail_q <= replay_take && payload_bad;
    end
  end

  always_ff @(posedge clk) begin
    if (replay_take) begin
      replay_fail_id_q <= replay_id_q;
    end
  end

  assign replay_fail = replay_fail_q;

  assign pend_go = pend_valid_q && !reissue_busy;
  assign read_drop = read_fail_q && !replay_fail_q && !replay_take && (!pend_valid_q || pend_go);
  assign pend_load = replay_fail_q || read_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
    end else if (pend_load) begin
      pend_valid_q <= 1'b1;
    end else if (pend_go) begin
      pend_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pend_load) begin
      pend_id_q <= replay_fail_q ? replay_fail_id_q : read_fetch_id_q;
    end
  end

  assign reissue_valid = pend_go;
  assign reissue_id = pend_id_q;

  // The log names the tracker entry
  always_comb begin
    ras_err                 = '0;
    ras_err.hit[ERR_DIR_CE] = pend_load;
    ras_err.line_addr       = LINE_ADDR_W'(replay_fail_q ? replay_fail_id_q : read_fetch_id_q);
    ras_err.agent           = HOME_ID;
  end

  // The state rows are wider than the word and its check bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  assign unused_bits = ^{meta_rd_data[RF_W-1:STATE_ROW_W]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
