// Round-robin pick of one tracker entry, with the winner's index.
// The staged pick splits the entries into groups of GROUP. Each group registers its own
// round-robin winner, chosen from the requests of the next cycle (req_next), and a round robin
// over the registered winners grants one per cycle. A winner that is no longer requested is
// skipped. A request is granted in the same cycle as with the flat pick when req_next is exact,
// and one cycle later when req_next is tied to req.
module wf_trk_pick #(
    parameter int unsigned N = 128,
    parameter bit STAGED = 1'b0,
    parameter int unsigned GROUP = 8,
    localparam int unsigned ID_W = $clog2(N)
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic [   N-1:0] req,
    // Only the staged pick reads the next requests
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [   N-1:0] req_next = '0,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            advance,
    output logic [   N-1:0] grant,
    output logic            grant_valid,
    output logic [ID_W-1:0] grant_id
);

  if (!STAGED) begin : g_flat

    wf_rr_arb #(
        .N(N)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (req),
        .grant      (grant),
        .grant_valid(grant_valid),
        .advance    (advance)
    );

    // One-hot to index
    always_comb begin
      grant_id = '0;
      for (int i = 0; i < N; i++) begin
        grant_id = grant_id | (grant[i] ? ID_W'(i) : '0);
      end
    end

  end else begin : g_staged

    localparam int unsigned GROUPS = N / GROUP;
    localparam int unsigned IDX_W = $clog2(GROUP);
    localparam int unsigned GRP_W = $clog2(GROUPS);

    logic [IDX_W-1:0] win_idx_q[GROUPS];
    logic [GROUP-1:0] win_vec_q[GROUPS];
    logic [GROUP-1:0] mask_q[GROUPS];
    logic [GROUPS-1:0] live;
    logic [GROUPS-1:0] group_grant;
    logic [GROUPS-1:0] taken;
    logic [GRP_W-1:0] group_id;
    logic [IDX_W-1:0] idx_sel;

    // Second level over the registered winners
    for (genvar g = 0; g < GROUPS; g++) begin : g_live
      assign live[g] = ((req[g*GROUP+:GROUP] & win_vec_q[g]) != '0);
    end

    wf_rr_arb #(
        .N(GROUPS)
    ) u_group_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (live),
        .grant      (group_grant),
        .grant_valid(grant_valid),
        .advance    (advance)
    );

    assign taken = advance ? group_grant : '0;

    always_comb begin
      group_id = '0;
      idx_sel  = '0;
      grant    = '0;
      for (int g = 0; g < int'(GROUPS); g++) begin
        group_id = group_id | (group_grant[g] ? GRP_W'(g) : '0);
        idx_sel = idx_sel | (group_grant[g] ? win_idx_q[g] : '0);
        grant[g*GROUP+:GROUP] = group_grant[g] ? win_vec_q[g] : '0;
      end
    end

    assign grant_id = {group_id, idx_sel};

    // First level, one round robin per group
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      logic [GROUP-1:0] mask_n;
      logic [GROUP-1:0] group_req;
      logic [GROUP-1:0] group_req_masked;
      logic [GROUP-1:0] pick;
      logic [IDX_W-1:0] pick_idx;

      // Where req_next is tied to req, the grant of this cycle is still requested
      assign mask_n = taken[g] ? ~((win_vec_q[g] << 1) - 1'b1) : mask_q[g];
      assign group_req = req_next[g*GROUP+:GROUP] & ~(taken[g] ? win_vec_q[g] : '0);
      assign group_req_masked = group_req & mask_n;
      assign pick = (group_req_masked != '0) ? (group_req_masked & ~(group_req_masked - 1'b1)) :
          (group_req & ~(group_req - 1'b1));

      always_comb begin
        pick_idx = '0;
        for (int i = 0; i < int'(GROUP); i++) begin
          pick_idx = pick_idx | (pick[i] ? IDX_W'(i) : '0);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mask_q[g]    <= '1;
          win_idx_q[g] <= '0;
          win_vec_q[g] <= '0;
        end else begin
          mask_q[g]    <= mask_n;
          win_idx_q[g] <= pick_idx;
          win_vec_q[g] <= pick;
        end
      end
    end

  end

endmodule
