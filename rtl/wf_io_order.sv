// I/O write ordering: each I/O agent's writes link into their line chains and complete in io_seq
// order. We keep eight places per agent indexed by the low bits of io_seq, and counts of the
// next write to link, to commit and to complete. A write that arrives in turn links at its
// allocation, a later one waits and is offered to the tracker once its predecessor has linked.
// A linked write looks up the directory only after its predecessor has committed, so it never
// holds a way busy while an earlier write of its agent still waits in a line chain. A write's
// place is freed and the turn to hand data to memory passes as its COMP leaves the tracker,
// because the agent may reuse the place as soon as the COMP reaches it.
// Byte enables of pulled beats are kept per data buffer slot in a register file, so every partial
// write, ordered or not, is written with its own WSTRB unless a holder returned the line dirty.
// Their row is full, so the parity of each beat's half is kept in flops beside it. A partial
// write whose enables fail the check has both beats of its slot poisoned before W reads them.
module wf_io_order
  import wf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Allocation of an I/O write
    input  logic       trk_io_arrive_valid,
    input  io_arrive_t trk_io_arrive,
    input  line_addr_t trk_io_arrive_line,
    output logic       io_trk_link_now,
    output logic       io_trk_ordered,

    // Deferred links
    output logic    io_trk_link_valid,
    output trk_id_t io_trk_link_id,
    input  logic    trk_io_link_ready,

    // Lookups, one write per agent once its predecessor has committed
    output logic     io_trk_lookup_now,
    output trk_vec_t io_trk_lookup,
    input  logic     dir_io_commit_valid,
    input  trk_id_t  dir_io_commit_id,

    // Completion turn
    output trk_vec_t io_trk_turn,
    input  logic     trk_io_done_valid,
    input  trk_id_t  trk_io_done_id,

    // Inbound beats, for the byte enables of partial writes
    input logic        ing_buf_wr_valid,
    // Only the slot, beat and byte enables matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input buf_wr_t     ing_buf_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    input dat_opcode_e ing_buf_wr_opcode,
    input logic        buf_ing_wr_ready,

    // Byte enables of the memory write being issued, which waits while they are read
    input  logic     trk_io_wr_valid,
    input  trk_id_t  trk_io_wr_id,
    input  logic     trk_io_wr_taken,
    output line_be_t io_mem_wr_be,
    output logic     io_mem_wr_hold,

    // Byte-enable errors: injection, poison of the write's slot, log
    input  logic    inject_be,
    output logic    io_buf_poison_valid,
    output trk_id_t io_buf_poison_slot,

    output err_evt_t io_ras_err,
    output err_evt_t io_be_ras_err
);

  localparam int unsigned PLACES = IO_MAX_OUTSTANDING;
  localparam int unsigned PLACE_W = $clog2(PLACES);

  typedef logic [PLACE_W-1:0] place_t;
  typedef logic [PLACES-1:0] place_vec_t;

  // Places per agent
  place_vec_t                     place_valid_q       [NUM_IO_AGENTS];
  place_vec_t                     place_linked_q      [NUM_IO_AGENTS];
  trk_id_t                        place_trk_q         [NUM_IO_AGENTS] [PLACES];
  io_seq_t                        link_next_q         [NUM_IO_AGENTS];
  io_seq_t                        commit_next_q       [NUM_IO_AGENTS];
  io_seq_t                        done_next_q         [NUM_IO_AGENTS];

  // Arrival
  io_seq_t                        arrive_distance;
  place_t                         arrive_place;
  logic                           arrive_in_window;
  logic                           arrive_ok;
  logic                           arrive_bad;

  // Links and turns
  logic       [NUM_IO_AGENTS-1:0] link_cand;
  logic       [NUM_IO_AGENTS-1:0] link_grant;
  logic                           link_fire;
  io_agent_t                      link_agent;
  logic                           link_second_first_q;
  logic                           link_hold_q;
  io_agent_t                      link_hold_agent_q;
  logic       [NUM_IO_AGENTS-1:0] lookup_valid;
  trk_id_t                        lookup_trk          [NUM_IO_AGENTS];
  logic       [NUM_IO_AGENTS-1:0] commit_hit;
  logic       [NUM_IO_AGENTS-1:0] turn_valid;
  trk_id_t                        turn_trk            [NUM_IO_AGENTS];
  logic       [NUM_IO_AGENTS-1:0] done_hit;

  // Byte enables
  trk_vec_t                       slot_partial_q;
  trk_vec_t                       slot_dirty_q;
  logic                           beat_fire;
  logic                           be_wr_en;
  line_be_t                       be_wr_mask;
  logic                           be_needed;
  logic                           be_rd_en;
  logic                           be_rd_valid_q;
  trk_id_t                        be_rd_id_q;
  line_be_t                       be_rd_data;
  line_be_t                       be_wr_data;
  logic       [        BEATS-1:0] be_parity_q         [  TRK_ENTRIES];
  logic       [        BEATS-1:0] be_rd_parity_q;
  logic       [        BEATS-1:0] be_half_bad;
  logic                           be_check;
  logic                           be_bad;
  logic                           be_inject_take;
  logic                           be_want;
  logic                           be_rd_block;
  logic                           be_st_valid_q;
  trk_id_t                        be_st_slot_q;
  logic                           be_st_beat_q;
  beat_be_t                       be_st_be_q;
  logic                           be_st_inject_q;

  err_evt_t                       err_q;
  err_evt_t                       be_err_q;

  // A write is taken in order only inside the agent's window of eight, in a free place
  assign arrive_distance = trk_io_arrive.seq - done_next_q[trk_io_arrive.io_agent];
  assign arrive_place = trk_io_arrive.seq[PLACE_W-1:0];
  assign arrive_in_window = (arrive_distance < io_seq_t'(PLACES));
  assign arrive_ok = arrive_in_window && !place_valid_q[trk_io_arrive.io_agent][arrive_place];
  assign arrive_bad = trk_io_arrive_valid && !arrive_ok;

  // An out-of-window write is served without order, so it links at once
  assign io_trk_ordered = arrive_ok;
  assign io_trk_link_now = !arrive_ok || (trk_io_arrive.seq == link_next_q[trk_io_arrive.io_agent]);

  // Deferred link candidates, the agents taking turns
  always_comb begin
    for (int a = 0; a < NUM_IO_AGENTS; a++) begin
      link_cand[a] = place_valid_q[a][link_next_q[a][PLACE_W-1:0]] &&
          !place_linked_q[a][link_next_q[a][PLACE_W-1:0]];
    end
  end

  // An offer not taken stays with its agent, so the link id holds until taken
  assign link_grant[1] = link_cand[1] &&
      (link_hold_q ? link_hold_agent_q : (link_second_first_q || !link_cand[0]));
  assign link_grant[0] = link_cand[0] && !link_grant[1];
  assign link_agent = io_agent_t'(link_grant[1]);
  assign io_trk_link_valid = (link_cand != '0);
  assign io_trk_link_id = place_trk_q[link_agent][link_next_q[link_agent][PLACE_W-1:0]];
  assign link_fire = io_trk_link_valid && trk_io_link_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_second_first_q <= 1'b0;
      link_hold_q         <= 1'b0;
      link_hold_agent_q   <= '0;
    end else begin
      link_hold_q <= io_trk_link_valid && !trk_io_link_ready;
      if (io_trk_link_valid) begin
        link_hold_agent_q <= link_agent;
      end
      if (link_fire) begin
        link_second_first_q <= !link_grant[1];
      end
    end
  end

  // Lookup: the oldest write of each agent that has not committed, once it has linked. A write
  // that arrives as the next to commit may go to the directory with its allocation.
  assign io_trk_lookup_now = !arrive_ok ||
      (trk_io_arrive.seq == commit_next_q[trk_io_arrive.io_agent]);

  always_comb begin
    io_trk_lookup = '0;
    for (int a = 0; a < NUM_IO_AGENTS; a++) begin
      lookup_valid[a] = place_valid_q[a][commit_next_q[a][PLACE_W-1:0]] &&
          place_linked_q[a][commit_next_q[a][PLACE_W-1:0]] &&
          ((commit_next_q[a] - done_next_q[a]) < io_seq_t'(PLACES));
      lookup_trk[a] = place_trk_q[a][commit_next_q[a][PLACE_W-1:0]];
      commit_hit[a] = dir_io_commit_valid && lookup_valid[a] && (lookup_trk[a] == dir_io_commit_id);
      if (lookup_valid[a]) begin
        io_trk_lookup[lookup_trk[a]] = 1'b1;
      end
    end
  end

  // Completion turn: the oldest write of each agent, once it has linked
  always_comb begin
    io_trk_turn = '0;
    for (int a = 0; a < NUM_IO_AGENTS; a++) begin
      turn_valid[a] = place_valid_q[a][done_next_q[a][PLACE_W-1:0]] &&
          place_linked_q[a][done_next_q[a][PLACE_W-1:0]];
      turn_trk[a] = place_trk_q[a][done_next_q[a][PLACE_W-1:0]];
      done_hit[a] = trk_io_done_valid && turn_valid[a] && (turn_trk[a] == trk_io_done_id);
      if (turn_valid[a]) begin
        io_trk_turn[turn_trk[a]] = 1'b1;
      end
    end
  end

  // Places and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int a = 0; a < NUM_IO_AGENTS; a++) begin
        place_valid_q[a]  <= '0;
        place_linked_q[a] <= '0;
        link_next_q[a]    <= '0;
        commit_next_q[a]  <= '0;
        done_next_q[a]    <= '0;
      end
    end else begin
      for (int a = 0; a < NUM_IO_AGENTS; a++) begin
        if (trk_io_arrive_valid && arrive_ok && (trk_io_arrive.io_agent == io_agent_t'(a))) begin
          place_valid_q[a][arrive_place]  <= 1'b1;
          place_linked_q[a][arrive_place] <= io_trk_link_now;
          if (io_trk_link_now) begin
            link_next_q[a] <= link_next_q[a] + 1'b1;
          end
        end
        if (link_fire && link_grant[a]) begin
          place_linked_q[a][link_next_q[a][PLACE_W-1:0]] <= 1'b1;
          link_next_q[a] <= link_next_q[a] + 1'b1;
        end
        if (commit_hit[a]) begin
          commit_next_q[a] <= commit_next_q[a] + 1'b1;
        end
        if (done_hit[a]) begin
          place_valid_q[a][done_next_q[a][PLACE_W-1:0]] <= 1'b0;
          place_linked_q[a][done_next_q[a][PLACE_W-1:0]] <= 1'b0;
          done_next_q[a] <= done_next_q[a] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (trk_io_arrive_valid && arrive_ok) begin
      place_trk_q[trk_io_arrive.io_agent][arrive_place] <= trk_io_arrive.trk_id;
    end
  end

  // Byte enables of pulled beats, and whether a holder sent the line dirty
  // A slot stops being partial once its write is taken or its COMP leaves. Both beats of a
  // pull always arrive, a beat with no enabled byte included, so each beat writes its half of the
  // slot's row and the row needs no clearing.
  assign beat_fire = ing_buf_wr_valid && buf_ing_wr_ready;
  assign be_wr_en  = beat_fire && (ing_buf_wr_opcode == DAT_WR_DATA);

  // Injection inverts byte 0's enable of the next beat written, under the true parity
  wf_inject_arm u_be_inject (
      .clk     (clk),
      .rst_n   (rst_n),
      .inject  (inject_be),
      .eligible(be_wr_en),
      .take    (be_inject_take)
  );

  // Write stage. The beat the ingress picks arrives late in the cycle and the write mask fans out
  // to every column of the register file, so a beat's enables and parity are written a cycle
  // after the beat. A read of the slot waits while its write is staged.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_st_valid_q <= 1'b0;
    end else begin
      be_st_valid_q <= be_wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (be_wr_en) begin
      be_st_slot_q   <= ing_buf_wr.slot;
      be_st_beat_q   <= ing_buf_wr.beat;
      be_st_be_q     <= ing_buf_wr.be;
      be_st_inject_q <= be_inject_take;
    end
  end

  assign be_wr_mask = be_st_beat_q ? {{BE_W{1'b1}}, {BE_W{1'b0}}} : {{BE_W{1'b0}}, {BE_W{1'b1}}};
  assign be_wr_data = {BEATS{be_st_be_q ^ beat_be_t'(be_st_inject_q)}};

  always_ff @(posedge clk) begin
    if (be_st_valid_q) begin
      be_parity_q[be_st_slot_q][be_st_beat_q] <= ^be_st_be_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_partial_q <= '0;
      slot_dirty_q   <= '0;
    end else begin
      for (int i = 0; i < TRK_ENTRIES; i++) begin
        if (trk_io_arrive_valid && (trk_io_arrive.trk_id == trk_id_t'(i))) begin
          slot_partial_q[i] <= trk_io_arrive.partial;
        end else if ((trk_io_wr_taken && (trk_io_wr_id == trk_id_t'(i))) ||
                     (trk_io_done_valid && (trk_io_done_id == trk_id_t'(i)))) begin
          slot_partial_q[i] <= 1'b0;
        end
        if (trk_io_arrive_valid && (trk_io_arrive.trk_id == trk_id_t'(i))) begin
          slot_dirty_q[i] <= 1'b0;
        end else if (beat_fire && (ing_buf_wr_opcode == DAT_SNP_RESP_DATA) &&
                     (ing_buf_wr.slot == trk_id_t'(i))) begin
          slot_dirty_q[i] <= 1'b1;
        end
      end
    end
  end

  // Strobe read
  // The register file answers a cycle after the read, so a partial write is held from the
  // memory interface for one cycle while its row is read. Other writes pass at once.
  assign be_needed   = slot_partial_q[trk_io_wr_id] && !slot_dirty_q[trk_io_wr_id];
  assign be_want     = trk_io_wr_valid && be_needed;
  assign be_rd_block = be_st_valid_q && (be_st_slot_q == trk_io_wr_id);
  assign be_rd_en    = be_want && !be_rd_block;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_rd_valid_q <= 1'b0;
      be_rd_id_q    <= '0;
    end else begin
      be_rd_valid_q <= be_rd_en;
      if (be_rd_en) begin
        be_rd_id_q <= trk_io_wr_id;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (be_rd_en) begin
      be_rd_parity_q <= be_parity_q[trk_io_wr_id];
    end
  end

  wf_rf_128x64 #(
      .ROWS(TRK_ENTRIES)
  ) u_be_rf (
      .clk    (clk),
      .rd_en  (be_rd_en),
      .rd_addr(trk_io_wr_id),
      .rd_data(be_rd_data),
      .wr_en  (be_st_valid_q),
      .wr_addr(be_st_slot_q),
      .wr_data(be_wr_data),
      .wr_mask(be_wr_mask)
  );

  assign io_mem_wr_hold = be_want && !(be_rd_valid_q && (be_rd_id_q == trk_io_wr_id));
  assign io_mem_wr_be   = be_needed ? be_rd_data : '1;

  // Check of the row the write is offered with. The slot's poison is set in the first cycle the
  // write can be taken, a cycle before the memory interface can read the slot for W.
  always_comb begin
    for (int beat = 0; beat < BEATS; beat++) begin
      be_half_bad[beat] = (^be_rd_data[beat*BE_W+:BE_W]) != be_rd_parity_q[beat];
    end
  end

  assign be_check = be_rd_valid_q && be_want && (be_rd_id_q == trk_io_wr_id);
  assign be_bad = be_check && (be_half_bad != '0);

  assign io_buf_poison_valid = be_bad;
  assign io_buf_poison_slot = be_rd_id_q;

  // One log per bad write, as it is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_err_q <= '0;
    end else begin
      be_err_q.hit <= '0;
      if (be_bad && trk_io_wr_taken) begin
        be_err_q.hit[ERR_BUF_PAR] <= 1'b1;
        be_err_q.line_addr        <= LINE_ADDR_W'({be_rd_id_q, !be_half_bad[0]});
        be_err_q.agent            <= HOME_ID;
      end
    end
  end

  assign io_be_ras_err = be_err_q;

  // A write outside the window or on a taken place breaks the agent's limit of eight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
    end else begin
      err_q.hit <= '0;
      if (arrive_bad) begin
        err_q.hit[ERR_PROTO] <= 1'b1;
        err_q.line_addr      <= trk_io_arrive_line;
        err_q.agent          <= AGENT_W'(IO_AGENT_BASE) + AGENT_W'(trk_io_arrive.io_agent);
      end
    end
  end

  assign io_ras_err = err_q;

endmodule
