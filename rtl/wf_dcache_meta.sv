// MD metadata table: the directory state that memory returns for each tracker entry's read.
// A directory-cache miss that has no state yet waits here, keeping its read, and replays into
// D0 once the metadata of that read is in. A head with no read of its own first asks the
// tracker to issue its line read, and gets a metadata-only read from here when the tracker
// declines. Metadata is kept only until its entry commits, so nothing carries over from one use
// of a tracker entry to the next.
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

    // Software-injected error for the next metadata word that arrives
    input logic inject_ue,

    input logic    commit_valid,
    input trk_id_t commit_id,
    input logic    cmpl_valid,
    input trk_id_t cmpl_id,

    // Entries of the line a writeback was created for, whose metadata may be older than it
    input trk_vec_t kill,

    input  trk_id_t  look_id,
    output logic     look_valid,
    output md_meta_t look_meta,
    output logic     look_ce,
    output logic     look_bad,

    input logic        wait_valid,
    input dir_lookup_t wait_lookup,

    // Line read of a waiting head, issued by the tracker when it takes the request
    output logic    dir_trk_rd_valid,
    output trk_id_t dir_trk_rd_id,
    input  logic    trk_dir_rd_taken,

    output logic        replay_valid,
    output dir_lookup_t replay_lookup,
    input  logic        replay_take,

    output logic        dir_mem_rd_valid,
    output mem_rd_req_t dir_mem_rd,
    input  logic        mem_dir_rd_ready
);

  typedef struct packed {
    req_opcode_e opcode;
    agent_id_t   req_agent;
    agent_txn_t  req_txn;
    line_addr_t  line_addr;
  } wait_payload_t;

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
  md_meta_t                   meta_q             [TRK_ENTRIES];
  logic          [       1:0] flag_q             [TRK_ENTRIES];
  wait_payload_t              payload_q          [TRK_ENTRIES];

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

  trk_vec_t                   ready;
  trk_vec_t                   replay_grant;
  logic                       replay_grant_valid;
  trk_id_t                    replay_grant_id;
  logic                       replay_load;
  logic                       replay_valid_q;
  dir_lookup_t                replay_lookup_q;

  trk_vec_t                   read_grant;
  logic                       read_grant_valid;
  trk_id_t                    read_grant_id;
  logic                       read_load;
  logic                       read_valid_q;
  mem_rd_req_t                read_q;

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

  // Entries
  for (genvar entry = 0; entry < TRK_ENTRIES; entry++) begin : g_entry
    logic here_commit;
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
    logic arrive_kill;
    logic rd_open_n;
    logic own_open_n;
    logic have_n;
    logic no_read;
    logic asked_n;

    assign here_commit = commit_valid && (commit_id == TRK_ID_W'(entry));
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
    assign arrive_kill = here_kill || (kill_q[entry] && !wait_q[entry]);

    // Open reads after this cycle's returns
    assign rd_open_n = (rd_open_q[entry] && !here_done && !(here_arrive && !here_own)) || here_spec;
    assign own_open_n = own_open_q[entry] && !here_own;
    assign have_n = (have_q[entry] && !here_kill) || (here_use && !arrive_kill);
    assign no_read = !have_n && !rd_open_n && !own_open_n && !need_read_q[entry];

    // A read the tracker took counts as open until it goes out. A writeback may cancel it, so
    // the claim is given up then and the entry falls back to reading on its own.
    assign ask[entry] = here_wait && no_read && !asked_q[entry];
    assign asked_n = ((asked_q[entry] && !here_spec) || (ask[entry] && trk_dir_rd_taken))
        && !kill[entry] && !here_commit;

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
      end else begin
        rd_open_q[entry] <= rd_open_n;
        asked_q[entry]   <= asked_n;

        // A waiting lookup whose reads all ended without usable metadata reads on its own
        if (here_commit) begin
          need_read_q[entry] <= 1'b0;
          own_open_q[entry]  <= own_open_n;
        end else if ((here_wait || wait_q[entry]) && no_read && !asked_n) begin
          need_read_q[entry] <= 1'b1;
          own_open_q[entry]  <= 1'b1;
        end else begin
          own_open_q[entry] <= own_open_n;
          if (here_issue) begin
            need_read_q[entry] <= 1'b0;
          end
        end

        if (here_commit) begin
          have_q[entry] <= 1'b0;
        end else begin
          have_q[entry] <= have_n;
        end

        if (here_commit) begin
          wait_q[entry]     <= 1'b0;
          replayed_q[entry] <= 1'b0;
        end else if (here_wait) begin
          wait_q[entry]     <= 1'b1;
          replayed_q[entry] <= 1'b0;
        end else if (here_pick) begin
          replayed_q[entry] <= 1'b1;
        end

        // The entry's reads of this use must all end before the next use begins
        if (here_commit) begin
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

    always_ff @(posedge clk) begin
      if (here_use) begin
        meta_q[entry] <= arrive_state;
        flag_q[entry] <= {arrive_meta_q.err || arrive_ue, arrive_ce};
      end
      if (here_wait) begin
        payload_q[entry] <= '{
            opcode: wait_lookup.opcode,
            req_agent: wait_lookup.req_agent,
            req_txn: wait_lookup.req_txn,
            line_addr: wait_lookup.line_addr
        };
      end
    end

    assign ready[entry] = wait_q[entry] && have_q[entry] && !replayed_q[entry];
  end

  // At most one lookup waits per cycle, so the ask names the waiting entry
  assign dir_trk_rd_valid = (ask != '0);
  assign dir_trk_rd_id    = wait_lookup.trk_id;

  // Lookup in D1
  assign look_valid = have_q[look_id];
  assign look_meta  = meta_q[look_id];
  assign look_bad   = flag_q[look_id][1];
  assign look_ce    = flag_q[look_id][0];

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
      replay_lookup_q <= '{
          trk_id: replay_grant_id,
          opcode: payload_q[replay_grant_id].opcode,
          req_agent: payload_q[replay_grant_id].req_agent,
          req_txn: payload_q[replay_grant_id].req_txn,
          line_addr: payload_q[replay_grant_id].line_addr
      };
    end
  end

  assign replay_valid  = replay_valid_q;
  assign replay_lookup = replay_lookup_q;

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

  assign read_load = read_grant_valid && (!read_valid_q || mem_dir_rd_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else if (read_load) begin
      read_valid_q <= 1'b1;
    end else if (mem_dir_rd_ready) begin
      read_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_load) begin
      read_q <= '{
          trk_id: read_grant_id,
          line_addr: payload_q[read_grant_id].line_addr,
          spec: 1'b0,
          meta_only: 1'b1
      };
    end
  end

  assign dir_mem_rd_valid = read_valid_q;
  assign dir_mem_rd = read_q;

endmodule
