// Formal harness for wf_dir_park: each set's parked lookups replay oldest first, once per park,
// a head that is owed a wake-up asks for its replay, and a shown replay turns urgent after its wait
module wf_dir_park_fv
  import wf_pkg::*;
#(
    parameter int unsigned NUM_WAKE = 3,
    parameter int unsigned WAIT_MAX = 2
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

    input sf_set_t look_set,
    input logic    replay_take,
    input logic    inject_park
);

  localparam int unsigned N = TRK_ENTRIES;

  typedef logic [N-1:0] entry_vec_t;

  typedef enum logic [1:0] {
    REF_FREE = 2'd0,
    REF_WAIT = 2'd1,
    REF_PIPE = 2'd2
  } ref_state_e;

  logic        look_parked;
  logic        replay_valid;
  dir_lookup_t replay_lookup;
  logic        replay_urgent;
  logic        reissue_valid;
  trk_id_t     reissue_id;
  err_evt_t    ras_err;

  wf_dir_park #(
      .NUM_WAKE(NUM_WAKE),
      .WAIT_MAX(WAIT_MAX)
  ) u_park (
      .clk          (clk),
      .rst_n        (rst_n),
      .park_valid   (park_valid),
      .park_lookup  (park_lookup),
      .park_set     (park_set),
      .park_replay  (park_replay),
      .park_woken   (park_woken),
      .park_no_room (park_no_room),
      .park_rsv     (park_rsv),
      .rsv_avail    (rsv_avail),
      .done_valid   (done_valid),
      .done_id      (done_id),
      .wake_valid   (wake_valid),
      .wake_set     (wake_set),
      .look_set     (look_set),
      .look_parked  (look_parked),
      .replay_valid (replay_valid),
      .replay_lookup(replay_lookup),
      .replay_urgent(replay_urgent),
      .replay_take  (replay_take),
      .inject_park  (inject_park),
      .reissue_valid(reissue_valid),
      .reissue_id   (reissue_id),
      .ras_err      (ras_err)
  );

  // Start in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // Reference table: each entry's state, set, the lookups of its set that parked before it and
  // are still parked, whether it is owed a wake-up, and whether it waits for eviction resources
  ref_state_e [N-1:0] state_q;
  sf_set_t    [N-1:0] set_q;
  entry_vec_t [N-1:0] ahead_q;
  entry_vec_t         owed_q;
  entry_vec_t         rsv_q;

  entry_vec_t         occupied;
  entry_vec_t         head;
  entry_vec_t         leave;
  entry_vec_t         same_set;
  entry_vec_t         ahead_new;
  logic               take;
  trk_id_t            take_id;
  trk_id_t            park_id;

  assign take    = replay_valid && replay_take;
  assign take_id = replay_lookup.trk_id;
  assign park_id = park_lookup.trk_id;

  always_comb begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      occupied[entry] = (state_q[entry] != REF_FREE);
      head[entry] = (ahead_q[entry] == '0);
      leave[entry]    = (done_valid && (done_id == trk_id_t'(entry))) ||
          (reissue_valid && (reissue_id == trk_id_t'(entry)));
      same_set[entry] = occupied[entry] && (set_q[entry] == park_set);
    end
    ahead_new = same_set & ~leave;
  end

  // The pipeline parks a new lookup only for an entry with nothing parked, parks again only a
  // replay it took, and commits only replays. A set event in the cycle a lookup parks reaches
  // the table as the lookup's own wake-up.
  always_comb begin
    m_park_new : assume (!(park_valid && !park_replay) || (state_q[park_id] == REF_FREE));
    m_park_replay : assume (!(park_valid && park_replay) || (state_q[park_id] == REF_PIPE));
    m_done_replay : assume (!done_valid || (state_q[done_id] == REF_PIPE));
    m_take_valid : assume (!replay_take || replay_valid);
    m_done_or_park : assume (!(done_valid && park_valid));
  end

  logic park_set_event;

  always_comb begin
    park_set_event = 1'b0;
    for (int unsigned port = 0; port < NUM_WAKE; port++) begin
      park_set_event = park_set_event || (wake_valid[port] && (wake_set[port] == park_set));
    end
  end

  always_comb begin
    m_park_event : assume (!(park_valid && !park_replay && park_set_event) || park_woken);
  end

  // Reference update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
      ahead_q <= '0;
      owed_q  <= '0;
      rsv_q   <= '0;
    end else begin
      for (int unsigned entry = 0; entry < N; entry++) begin
        logic event_here;
        event_here = rsv_q[entry] && rsv_avail;
        for (int unsigned port = 0; port < NUM_WAKE; port++) begin
          event_here = event_here || (wake_valid[port] && (wake_set[port] == set_q[entry]));
        end

        if (park_valid && (park_id == trk_id_t'(entry))) begin
          state_q[entry] <= REF_WAIT;
          rsv_q[entry]   <= park_rsv;
          if (park_replay) begin
            owed_q[entry] <= park_woken;
          end else begin
            // A new lookup whose predecessors all leave as it parks is a head woken by them
            ahead_q[entry] <= ahead_new;
            owed_q[entry]  <= park_woken || ((ahead_new == '0) && (!park_no_room || (same_set != '0)));
          end
        end else if (leave[entry]) begin
          state_q[entry] <= REF_FREE;
          ahead_q[entry] <= '0;
          owed_q[entry]  <= 1'b0;
        end else begin
          if (take && (take_id == trk_id_t'(entry))) begin
            state_q[entry] <= REF_PIPE;
            owed_q[entry]  <= 1'b0;
          end else if ((state_q[entry] == REF_WAIT) &&
                       ((head[entry] && event_here) ||
                        (!head[entry] && ((ahead_q[entry] & ~leave) == '0)))) begin
            owed_q[entry] <= 1'b1;
          end
          ahead_q[entry] <= ahead_q[entry] & ~leave;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (park_valid && !park_replay) begin
      set_q[park_id] <= park_set;
    end
  end

  // A replay leaves only for a woken lookup with no older parked lookup of its set, and only
  // once per park. A dropped replay was on its way out in the same way.
  always_comb begin
    a_take_head : assert (!take || head[take_id]);
    a_take_owed : assert (!take || ((state_q[take_id] == REF_WAIT) && owed_q[take_id]));
    a_drop_head :
    assert (!reissue_valid || ((state_q[reissue_id] == REF_WAIT) && owed_q[reissue_id] && head[reissue_id]));
  end

  // A shown replay stays until it is taken, and it is urgent exactly once it has waited WAIT_MAX
  // cycles. The pipeline gives an urgent replay the next D0 cycle.
  localparam int unsigned WAIT_W = $clog2(WAIT_MAX + 1);

  logic [WAIT_W-1:0] waited_q;
  logic              shown_q;
  trk_id_t           shown_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited_q <= '0;
      shown_q  <= 1'b0;
    end else begin
      shown_q <= replay_valid && !replay_take;
      if (!replay_valid || replay_take) begin
        waited_q <= '0;
      end else if (waited_q != WAIT_W'(WAIT_MAX)) begin
        waited_q <= waited_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    shown_id_q <= replay_lookup.trk_id;
  end

  always_comb begin
    a_replay_held : assert (!shown_q || (replay_valid && (replay_lookup.trk_id == shown_id_q)));
    a_urgent : assert (replay_urgent == (replay_valid && (waited_q == WAIT_W'(WAIT_MAX))));
    a_wait_count : assert (!replay_valid || (u_park.replay_wait_q == waited_q));
  end

  // D1 sees every set with a lookup parked or replaying
  logic look_model;

  always_comb begin
    look_model = 1'b0;
    for (int unsigned entry = 0; entry < N; entry++) begin
      look_model = look_model || (occupied[entry] && (set_q[entry] == look_set));
    end
  end

  always_comb begin
    a_look : assert (look_parked == look_model);
  end

  // Entries parked behind a given one
  function automatic entry_vec_t ahead_of(int unsigned entry);
    entry_vec_t behind;
    for (int unsigned other = 0; other < N; other++) begin
      behind[other] = ahead_q[other][entry];
    end
    return behind;
  endfunction

  // Per entry: a head owed a wake-up asks the arbiter for its replay, and the table's own record
  // matches the reference. The record checks carry the induction.

  for (genvar entry = 0; entry < N; entry++) begin : g_check
    localparam trk_id_t ID = trk_id_t'(entry);

    logic rtl_wait;
    logic rtl_replay;
    logic in_pick;
    logic in_read;
    logic in_replay;

    assign rtl_wait   = (u_park.state_q[entry] == 2'd1);
    assign rtl_replay = (u_park.state_q[entry] == 2'd2);
    assign in_pick    = u_park.pick_valid_q && (u_park.pick_id_q == ID);
    assign in_read    = u_park.read_valid_q && (u_park.read_id_q == ID);
    assign in_replay  = u_park.replay_valid_q && (u_park.replay_id_q == ID);

    // The lookup ahead is the newest of the older ones
    trk_id_t older_id;
    logic    older_ok;

    assign older_id = u_park.older_id_q[entry];
    assign older_ok = ahead_q[entry][older_id] &&
        (ahead_q[older_id] == (ahead_q[entry] & ~(entry_vec_t'(1) << older_id)));

    always_comb begin
      a_ready : assert (u_park.ready[entry] == (rtl_wait && owed_q[entry] && head[entry]));
      a_occupied : assert (u_park.occupied[entry] == occupied[entry]);
      a_state_wait : assert (!rtl_wait || (state_q[entry] == REF_WAIT));
      a_state_pipe : assert ((state_q[entry] != REF_PIPE) || rtl_replay);
      a_queued :
      assert (!(rtl_replay && (state_q[entry] == REF_WAIT)) || (owed_q[entry] && head[entry]));
      a_staged :
      assert ((rtl_replay && (state_q[entry] == REF_WAIT)) == (in_pick || in_read || in_replay));
      a_stage_once : assert ((32'(in_pick) + 32'(in_read) + 32'(in_replay)) <= 32'd1);
      a_woken : assert (!rtl_wait || (u_park.woken_q[entry] == owed_q[entry]));
      a_replay_clear :
      assert (!rtl_replay || (!u_park.woken_q[entry] && !u_park.has_older_q[entry]));
      a_set : assert (!occupied[entry] || (u_park.set_q[entry] == set_q[entry]));
      a_rsv : assert (!occupied[entry] || (u_park.rsv_q[entry] == rsv_q[entry]));
      a_has_older : assert (!occupied[entry] || (u_park.has_older_q[entry] == !head[entry]));
      a_older_id : assert (!(occupied[entry] && !head[entry]) || older_ok);
      a_tail : assert (u_park.tail_q[entry] == (occupied[entry] && !(|(ahead_of(entry)))));
      a_free_clear : assert (occupied[entry] || ((ahead_q[entry] == '0) && !owed_q[entry]));
    end
  end

  // The reference order is a total order over each set's parked lookups
  for (genvar entry = 0; entry < N; entry++) begin : g_order
    for (genvar other = 0; other < N; other++) begin : g_other
      if (entry == other) begin : g_self
        always_comb begin
          a_not_self : assert (!ahead_q[entry][entry]);
        end
      end else begin : g_pair
        logic both_in_set;

        assign both_in_set = occupied[other] && occupied[entry] && (set_q[other] == set_q[entry]);

        always_comb begin
          a_ahead_same : assert (!ahead_q[entry][other] || both_in_set);
          a_ahead_total : assert (!both_in_set || (ahead_q[entry][other] != ahead_q[other][entry]));
          a_ahead_trans :
          assert (!ahead_q[entry][other] || ((ahead_q[other] & ~ahead_q[entry]) == '0));
        end
      end
    end
  end

  // The pick, read and replay stages hold different entries
  always_comb begin
    a_pick_read :
    assert (!(u_park.pick_valid_q && u_park.read_valid_q) || (u_park.pick_id_q != u_park.read_id_q));
    a_pick_replay :
    assert (!(u_park.pick_valid_q && u_park.replay_valid_q) || (u_park.pick_id_q != u_park.replay_id_q));
    a_read_replay :
    assert (!(u_park.read_valid_q && u_park.replay_valid_q) || (u_park.read_id_q != u_park.replay_id_q));
  end

  // Reached: a lookup woken as the older one of its set leaves, a replay that parks again, a
  // dropped replay, a head woken by eviction resources, and a drop in the cycle a new lookup of
  // the same set parks, which is where the lost wake-up starts
  entry_vec_t behind_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      behind_q <= '0;
    end else if (park_valid && !park_replay) begin
      behind_q[park_id] <= (ahead_new != '0);
    end
  end

  entry_vec_t rsv_wake;

  always_comb begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      rsv_wake[entry] = (u_park.state_q[entry] == 2'd1) && head[entry] && rsv_q[entry] && !owed_q[entry] &&
          rsv_avail;
    end
  end

  always_comb begin
    c_next_woken : cover ((u_park.ready & behind_q) != '0);
    c_park_again : cover (park_valid && park_replay);
    c_drop : cover (reissue_valid);
    c_rsv_wake : cover (rsv_wake != '0);
    c_drop_held : cover (u_park.replay_valid_q && u_park.replay_bad_q && park_valid && !park_replay);
    c_urgent_take : cover (replay_urgent && replay_take);
  end

endmodule
