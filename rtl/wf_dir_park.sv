// Park table: lookups with no way to take or whose line is being evicted, one per tracker entry.
// Parked lookups of one set form a list in arrival order, and only the head is woken: by a set
// event, by its predecessor committing, or by eviction resources coming free if it lacked them.
// Woken heads move toward D0 one at a time, round robin over sets, and the winner's lookup is read
// from a register file in the next cycle and checked into the replay register in the one after.
// The replay waits there for a D0 cycle that no arriving lookup uses, or until it turns urgent.
// A replaying head keeps its entry and its row. A row that fails its parity check is not replayed:
// its entry leaves as if it had committed and the tracker issues the lookup again.
module wf_dir_park
  import wf_pkg::*;
#(
    parameter int unsigned NUM_WAKE = 2,
    parameter int unsigned WAIT_MAX = DIR_REPLAY_WAIT
) (
    input logic clk,
    input logic rst_n,

    input logic        park_valid,
    input dir_lookup_t park_lookup,
    input sf_set_t     park_set,
    input logic        park_replay,
    input logic        park_woken,
    input logic        park_no_room,
    input logic        park_rsv,
    input logic        rsv_avail,

    input logic    done_valid,
    input trk_id_t done_id,

    input logic    [NUM_WAKE-1:0] wake_valid,
    input sf_set_t [NUM_WAKE-1:0] wake_set,

    input  sf_set_t look_set,
    output logic    look_parked,

    output logic        replay_valid,
    output dir_lookup_t replay_lookup,
    output logic        replay_urgent,
    input  logic        replay_take,

    input  logic     inject_park,
    output logic     reissue_valid,
    output trk_id_t  reissue_id,
    output err_evt_t ras_err
);

  localparam int unsigned GROUP_SIZE = 8;
  localparam int unsigned GROUPS = TRK_ENTRIES / GROUP_SIZE;
  localparam int unsigned RF_W = 64;
  localparam int unsigned WAIT_W = $clog2(WAIT_MAX + 1);

  typedef enum logic [1:0] {
    PARK_FREE   = 2'd0,
    PARK_WAIT   = 2'd1,
    PARK_REPLAY = 2'd2
  } park_state_e;

  typedef struct packed {
    req_opcode_e opcode;
    agent_id_t   req_agent;
    agent_txn_t  req_txn;
    line_addr_t  line_addr;
  } park_payload_t;

  localparam int unsigned PAYLOAD_W = $bits(park_payload_t);

  if (PAYLOAD_W + RF_CHECK_W > RF_W) begin : g_bad_row
    $error("park table row of %0d bits has no room for its check bits", PAYLOAD_W);
  end

  park_state_e   [TRK_ENTRIES-1:0] state_q;
  logic          [TRK_ENTRIES-1:0] woken_q;
  logic          [TRK_ENTRIES-1:0] rsv_q;
  logic          [TRK_ENTRIES-1:0] has_older_q;
  trk_id_t       [TRK_ENTRIES-1:0] older_id_q;
  logic          [TRK_ENTRIES-1:0] tail_q;
  sf_set_t       [TRK_ENTRIES-1:0] set_q;
  logic                            pick_valid_q;
  trk_id_t                         pick_id_q;
  logic                            read_valid_q;
  trk_id_t                         read_id_q;
  logic                            replay_valid_q;
  trk_id_t                         replay_id_q;
  park_payload_t                   replay_payload_q;
  logic                            replay_bad_q;
  logic          [     WAIT_W-1:0] replay_wait_q;

  logic          [TRK_ENTRIES-1:0] occupied;
  logic          [TRK_ENTRIES-1:0] tail_hit;
  logic                            tail_any;
  trk_id_t                         tail_id;
  logic          [TRK_ENTRIES-1:0] ready;
  logic          [TRK_ENTRIES-1:0] winner;
  logic                            load;
  logic                            read;
  logic                            move;
  logic                            drop;
  logic                            free_valid;
  trk_id_t                         free_id;
  trk_id_t                         winner_id;
  logic          [     GROUPS-1:0] group_req;
  logic          [     GROUPS-1:0] group_grant;
  logic                            group_any;
  logic                            park_write;
  park_payload_t                   park_payload;
  logic                            inject_take;
  logic          [       RF_W-1:0] rf_wr_data;
  logic          [       RF_W-1:0] rf_rd_data;
  park_payload_t                   rf_payload;
  logic                            rf_bad;

  assign park_payload = '{
          opcode: park_lookup.opcode,
          req_agent: park_lookup.req_agent,
          req_txn: park_lookup.req_txn,
          line_addr: park_lookup.line_addr
      };

  always_comb begin
    for (int unsigned entry = 0; entry < TRK_ENTRIES; entry++) begin
      occupied[entry] = (state_q[entry] != PARK_FREE);
      tail_hit[entry] = occupied[entry] && tail_q[entry] && (set_q[entry] == park_set);
      ready[entry]    = (state_q[entry] == PARK_WAIT) && woken_q[entry] && !has_older_q[entry];
    end
  end

  // Tail of the set a new lookup joins
  always_comb begin
    tail_any = (tail_hit != '0);
    tail_id  = '0;
    for (int unsigned entry = 0; entry < TRK_ENTRIES; entry++) begin
      if (tail_hit[entry]) begin
        tail_id = tail_id | trk_id_t'(entry);
      end
    end
  end

  // Replay choice, round robin in two levels to keep the arbiters short. The picked entry is
  // read when the read stage is free or moving on, and the read stage moves into the replay
  // register when that is free, taken or dropped.
  assign drop = replay_valid_q && replay_bad_q && !done_valid && !park_write;
  assign move = read_valid_q && (!replay_valid_q || replay_take || drop);
  assign read = pick_valid_q && (!read_valid_q || move);
  assign load = group_any && (!pick_valid_q || read);

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    logic [GROUP_SIZE-1:0] member_grant;


    wf_rr_arb #(
        .N(GROUP_SIZE)
    ) u_member_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (ready[group*GROUP_SIZE+:GROUP_SIZE]),
        .grant      (member_grant),
        .grant_valid(group_req[group]),
        .advance    (load && group_grant[group])
    );

    assign winner[group*GROUP_SIZE+:GROUP_SIZE] = group_grant[group] ? member_grant : '0;
  end

  wf_rr_arb #(
      .N(GROUPS)
  ) u_group_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (group_req),
      .grant      (group_grant),
      .grant_valid(group_any),
      .advance    (load)
  );

  always_comb begin
    winner_id = '0;
    for (int unsigned entry = 0; entry < TRK_ENTRIES; entry++) begin
      if (winner[entry]) begin
        winner_id = winner_id | trk_id_t'(entry);
      end
    end
  end

  // Entries
  for (genvar entry = 0; entry < TRK_ENTRIES; entry++) begin : g_entry
    logic park_here;
    logic park_new;
    logic done_here;
    logic next_here;
    logic wake_here;

    assign park_here = park_valid && (park_lookup.trk_id == TRK_ID_W'(entry));
    assign park_new  = park_here && !park_replay;
    assign done_here = free_valid && (free_id == TRK_ID_W'(entry));
    assign next_here = has_older_q[entry] && free_valid && (older_id_q[entry] == free_id);

    always_comb begin
      wake_here = 1'b0;
      for (int unsigned port = 0; port < NUM_WAKE; port++) begin
        wake_here = wake_here | (wake_valid[port] && (wake_set[port] == set_q[entry]));
      end
      wake_here = (wake_here || (rsv_q[entry] && rsv_avail)) && (state_q[entry] == PARK_WAIT)
          && !has_older_q[entry];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[entry]     <= PARK_FREE;
        woken_q[entry]     <= 1'b0;
        has_older_q[entry] <= 1'b0;
        older_id_q[entry]  <= '0;
        tail_q[entry]      <= 1'b0;
      end else begin
        // State
        if (park_here) begin
          state_q[entry] <= PARK_WAIT;
        end else if (done_here) begin
          state_q[entry] <= PARK_FREE;
        end else if (load && winner[entry]) begin
          state_q[entry] <= PARK_REPLAY;
        end

        // Wake. A new head that parked only behind others, which have left since, wakes at once.
        if (park_here) begin
          woken_q[entry] <= park_woken || (park_new && !tail_any && !park_no_room);
        end else if (load && winner[entry]) begin
          woken_q[entry] <= 1'b0;
        end else if (next_here || wake_here) begin
          woken_q[entry] <= 1'b1;
        end

        // Place in the set's list
        if (park_new) begin
          has_older_q[entry] <= tail_any;
          older_id_q[entry]  <= tail_id;
        end else if (next_here) begin
          has_older_q[entry] <= 1'b0;
        end

        if (park_new) begin
          tail_q[entry] <= 1'b1;
        end else if ((park_valid && !park_replay && tail_hit[entry]) || done_here) begin
          tail_q[entry] <= 1'b0;
        end
      end
    end

    // Heads that found a victim but no eviction slot or tracker entry wake when both are free
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rsv_q[entry] <= 1'b0;
      end else if (park_here) begin
        rsv_q[entry] <= park_rsv;
      end
    end

    always_ff @(posedge clk) begin
      if (park_new) begin
        set_q[entry] <= park_set;
      end
    end
  end

  // A commit in D3 and a dropped replay leave the table alike. A drop waits for a cycle without a
  // commit, so one entry leaves per cycle, and without a new park, which could join the set's list
  // behind the dropped entry in the cycle it leaves and never hear of its going.
  assign free_valid = done_valid || drop;
  assign free_id    = done_valid ? done_id : replay_id_q;

  // Lookups of parked entries. An entry is written only when it parks anew, and it is read only
  // while it replays, so a read never meets a write of its own row.
  assign park_write = park_valid && !park_replay;

  // Injection flips line address bit 0 of the next row written, under the true parity
  wf_inject_arm u_inject (
      .clk     (clk),
      .rst_n   (rst_n),
      .inject  (inject_park),
      .eligible(park_write),
      .take    (inject_take)
  );

  assign rf_wr_data = rf_with_check(RF_W'(park_payload), PAYLOAD_W) ^ RF_W'(inject_take);

  wf_rf_128x64 #(
      .ROWS(TRK_ENTRIES)
  ) u_rf (
      .clk    (clk),
      .rd_en  (read),
      .rd_addr(pick_id_q),
      .rd_data(rf_rd_data),
      .wr_en  (park_write),
      .wr_addr(park_lookup.trk_id),
      .wr_data(rf_wr_data),
      .wr_mask('1)
  );

  // Row check on its way into the replay register
  assign rf_payload = rf_rd_data[PAYLOAD_W-1:0];
  assign rf_bad = (rf_group_parity(rf_rd_data) != '0);

  // Lookup in D1: any lookup of this set parked or replaying
  always_comb begin
    look_parked = 1'b0;
    for (int unsigned entry = 0; entry < TRK_ENTRIES; entry++) begin
      look_parked = look_parked | (occupied[entry] && (set_q[entry] == look_set));
    end
  end

  // Picked entry, read stage, then the replay register toward D0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
    end else if (load) begin
      pick_valid_q <= 1'b1;
    end else if (read) begin
      pick_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      pick_id_q <= winner_id;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else if (read) begin
      read_valid_q <= 1'b1;
    end else if (move) begin
      read_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read) begin
      read_id_q <= pick_id_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_valid_q <= 1'b0;
    end else if (move) begin
      replay_valid_q <= 1'b1;
    end else if (replay_take || drop) begin
      replay_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      replay_id_q      <= read_id_q;
      replay_payload_q <= rf_payload;
      replay_bad_q     <= rf_bad;
    end
  end

  assign replay_valid = replay_valid_q && !replay_bad_q;

  // Cycles the shown replay has waited for D0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_wait_q <= '0;
    end else if (!replay_valid || replay_take) begin
      replay_wait_q <= '0;
    end else if (!replay_urgent) begin
      replay_wait_q <= replay_wait_q + 1'b1;
    end
  end

  assign replay_urgent = replay_valid && (replay_wait_q == WAIT_W'(WAIT_MAX));

  assign replay_lookup = '{
          trk_id: replay_id_q,
          opcode: replay_payload_q.opcode,
          req_agent: replay_payload_q.req_agent,
          req_txn: replay_payload_q.req_txn,
          line_addr: replay_payload_q.line_addr
      };

  // Dropped replay: the tracker issues the lookup again, and the log names the entry
  assign reissue_valid = drop;
  assign reissue_id = replay_id_q;

  always_comb begin
    ras_err                 = '0;
    ras_err.hit[ERR_DIR_CE] = drop;
    ras_err.line_addr       = LINE_ADDR_W'(replay_id_q);
    ras_err.agent           = HOME_ID;
  end

endmodule
