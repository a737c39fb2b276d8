// Assertions for every wf_dir_park, against a reference of each set's parked lookups in order
// The checker reads only the entry numbers of the lookups, and its disable iff samples the
// asynchronous reset on the clock
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module wf_dir_park_chk
  import wf_pkg::*;
#(
    parameter int unsigned NUM_WAKE = 2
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
    input logic    look_parked,

    input logic        replay_valid,
    input dir_lookup_t replay_lookup,
    input logic        replay_take,

    input logic    reissue_valid,
    input trk_id_t reissue_id,

    input logic [TRK_ENTRIES-1:0][1:0] state_q,
    input logic [TRK_ENTRIES-1:0]      ready
);

  localparam int unsigned N = TRK_ENTRIES;
  localparam logic [1:0] RTL_WAIT = 2'd1;

  typedef logic [N-1:0] entry_vec_t;

  typedef enum logic [1:0] {
    REF_FREE = 2'd0,
    REF_WAIT = 2'd1,
    REF_PIPE = 2'd2
  } ref_state_e;

  // Reference: state, set, the older lookups of the set still parked, and a wake-up owed
  ref_state_e ref_state_q[N];
  sf_set_t    ref_set_q  [N];
  entry_vec_t ahead_q    [N];
  entry_vec_t owed_q;
  entry_vec_t rsv_q;

  entry_vec_t occupied;
  entry_vec_t head;
  entry_vec_t leave;
  entry_vec_t same_set;
  entry_vec_t ahead_new;
  logic       take;
  trk_id_t    take_id;
  trk_id_t    park_id;
  logic       park_event;
  logic       look_model;

  assign take    = replay_valid && replay_take;
  assign take_id = replay_lookup.trk_id;
  assign park_id = park_lookup.trk_id;

  always_comb begin
    look_model = 1'b0;
    park_event = 1'b0;
    for (int unsigned entry = 0; entry < N; entry++) begin
      occupied[entry] = (ref_state_q[entry] != REF_FREE);
      head[entry] = (ahead_q[entry] == '0);
      leave[entry]    = (done_valid && (done_id == trk_id_t'(entry))) ||
          (reissue_valid && (reissue_id == trk_id_t'(entry)));
      same_set[entry] = occupied[entry] && (ref_set_q[entry] == park_set);
      look_model = look_model || (occupied[entry] && (ref_set_q[entry] == look_set));
    end
    ahead_new = same_set & ~leave;
    for (int unsigned port = 0; port < NUM_WAKE; port++) begin
      park_event = park_event || (wake_valid[port] && (wake_set[port] == park_set));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned entry = 0; entry < N; entry++) begin
        ref_state_q[entry] <= REF_FREE;
        ahead_q[entry]     <= '0;
      end
      owed_q <= '0;
      rsv_q  <= '0;
    end else begin
      for (int unsigned entry = 0; entry < N; entry++) begin
        logic event_here;
        event_here = rsv_q[entry] && rsv_avail;
        for (int unsigned port = 0; port < NUM_WAKE; port++) begin
          event_here = event_here || (wake_valid[port] && (wake_set[port] == ref_set_q[entry]));
        end

        if (park_valid && (park_id == trk_id_t'(entry))) begin
          ref_state_q[entry] <= REF_WAIT;
          rsv_q[entry]       <= park_rsv;
          if (park_replay) begin
            owed_q[entry] <= park_woken;
          end else begin
            ref_set_q[entry] <= park_set;
            ahead_q[entry] <= ahead_new;
            owed_q[entry]    <= park_woken ||
                ((ahead_new == '0) && (!park_no_room || (same_set != '0)));
          end
        end else if (leave[entry]) begin
          ref_state_q[entry] <= REF_FREE;
          ahead_q[entry]     <= '0;
          owed_q[entry]      <= 1'b0;
        end else begin
          if (take && (take_id == trk_id_t'(entry))) begin
            ref_state_q[entry] <= REF_PIPE;
            owed_q[entry]      <= 1'b0;
          end else if ((ref_state_q[entry] == REF_WAIT) &&
                       ((head[entry] && event_here) ||
                        (!head[entry] && ((ahead_q[entry] & ~leave) == '0)))) begin
            owed_q[entry] <= 1'b1;
          end
          ahead_q[entry] <= ahead_q[entry] & ~leave;
        end
      end
    end
  end

  // Pipeline rules the table relies on
  a_park_new_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_valid && !park_replay |-> ref_state_q[park_id] == REF_FREE);
  a_park_replay_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_valid && park_replay |-> ref_state_q[park_id] == REF_PIPE);
  a_done_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> ref_state_q[done_id] == REF_PIPE);
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) replay_take |-> replay_valid);
  a_done_or_park :
  assert property (@(posedge clk) disable iff (!rst_n) !(done_valid && park_valid));
  a_park_event_woken :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_valid && !park_replay && park_event |-> park_woken);

  // Oldest first, once per park, and only when woken
  a_take_head :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> head[take_id]);
  a_take_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> ref_state_q[take_id] == REF_WAIT && owed_q[take_id]);
  a_drop_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      reissue_valid |-> ref_state_q[reissue_id] == REF_WAIT && owed_q[reissue_id] &&
      head[reissue_id]);

  // A waiting head owed a wake-up asks for its replay, and no other entry does
  for (genvar entry = 0; entry < N; entry++) begin : g_ready
    a_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        ready[entry] == ((state_q[entry] == RTL_WAIT) && owed_q[entry] && head[entry]));
  end

  a_look :
  assert property (@(posedge clk) disable iff (!rst_n) look_parked == look_model);

endmodule

bind wf_dir_park wf_dir_park_chk #(
    .NUM_WAKE(NUM_WAKE)
) u_chk (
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
    .replay_take  (replay_take),
    .reissue_valid(reissue_valid),
    .reissue_id   (reissue_id),
    .state_q      (state_q),
    .ready        (ready)
);
