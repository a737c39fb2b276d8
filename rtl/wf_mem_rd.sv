// Read slot table: 64 reads, each from acceptance to its last beat. A read whose line has a
// pending write goes through the registered lookup, which names one table entry to wait on,
// and when that entry frees it looks the line up again, since later writes or an older entry
// of the line may still be there. A read with no hazard
// goes straight to the AR register when nothing is queued ahead of it, so ARVALID follows the
// request by one cycle. The read ID is the slot, and beats are counted per slot. A drop applies to
// the reads of its entry accepted in earlier cycles, so a drop and a re-read may share a cycle.
// An MD metadata-only read is a single beat and belongs to the directory pipeline, so tracker
// drops pass it by. A read already past its write lookup when a metadata write of its line
// arrives is marked stale, because its metadata may be older than that write.
module wf_mem_rd
  import wf_pkg::*;
  import wf_mem_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic run,

    input  logic        trk_mem_rd_valid,
    input  mem_rd_req_t trk_mem_rd,
    output logic        mem_trk_rd_ready,
    input  logic        trk_mem_drop_valid,
    input  trk_id_t     trk_mem_drop_id,

    input logic       stale_valid,
    input line_addr_t stale_line,

    // Pending-write lookups
    input  logic       pwt_rd_hit,
    input  logic       pwt_rd_same_cycle,
    output line_addr_t recheck_line,
    input  logic       pwt_recheck_hit,
    input  pwt_idx_t   pwt_recheck_wait_idx,
    input  pwt_release_t pwt_release[PWT_RELEASES],

    // AR channel
    output logic                  home_axi_arvalid,
    input  logic                  axi_home_arready,
    output logic [  AXI_ID_W-1:0] home_axi_arid,
    output logic [AXI_ADDR_W-1:0] home_axi_araddr,
    output logic [           7:0] home_axi_arlen,
    output logic [           2:0] home_axi_arsize,
    output logic [           1:0] home_axi_arburst,
    output logic [           3:0] home_axi_arcache,
    output logic [           2:0] home_axi_arprot,

    // R beats as accepted
    input  logic     r_fire,
    input  rd_slot_t r_slot,
    input  logic     r_err,
    output logic     r_beat,

    // R beat at the head of the buffer write queue
    input  rd_slot_t   head_slot,
    output logic       head_live,
    output trk_id_t    head_trk_id,
    output logic       head_dropped,
    output logic       head_err,
    output line_addr_t head_line,
    output logic       head_spec,
    output logic       head_meta_only,
    output logic       head_stale,
    input  logic       head_done
);

  rd_state_e    state_q             [READ_SLOTS];
  trk_id_t      trk_id_q            [READ_SLOTS];
  line_addr_t   line_q              [READ_SLOTS];
  pwt_idx_t     wait_idx_q          [READ_SLOTS];
  rd_slot_vec_t dropped_q;
  rd_slot_vec_t beat_q;
  rd_slot_vec_t err_q;
  rd_slot_vec_t spec_q;
  rd_slot_vec_t meta_only_q;
  rd_slot_vec_t stale_q;
  rd_slot_vec_t stale_match;

  rd_slot_vec_t is_free;
  rd_slot_vec_t is_recheck;
  rd_slot_vec_t is_arq;
  rd_slot_vec_t released;
  rd_slot_vec_t drop_match;

  logic         rd_fire;
  rd_slot_t     alloc_slot;
  rd_state_e    alloc_state;
  logic         fresh_go;
  logic         fresh_bypass;

  rd_slot_vec_t recheck_grant;
  logic         recheck_grant_valid;
  logic         recheck_valid_q;
  rd_slot_t     recheck_slot_q;
  line_addr_t   recheck_line_q;
  logic         lookup_valid_q;
  rd_slot_t     lookup_slot_q;

  rd_slot_vec_t arq_grant;
  logic         arq_grant_valid;
  logic         arq_load;
  rd_slot_t     arq_slot;
  logic         ar_free;
  logic         ar_fire;
  logic         arvalid_q;
  rd_slot_t     ar_slot_q;
  line_addr_t   ar_line_q;
  logic         ar_meta_only_q;

  always_comb begin
    for (int s = 0; s < READ_SLOTS; s++) begin
      is_free[s] = (state_q[s] == RS_FREE);
      is_recheck[s] = (state_q[s] == RS_RECHECK);
      is_arq[s] = (state_q[s] == RS_ARQ);
      released[s] = 1'b0;
      for (int k = 0; k < PWT_RELEASES; k++) begin
        if (pwt_release[k].valid && (pwt_release[k].idx == wait_idx_q[s])) begin
          released[s] = (state_q[s] == RS_WAIT);
        end
      end
      drop_match[s] = !is_free[s] && !meta_only_q[s] && trk_mem_drop_valid
          && (trk_id_q[s] == trk_mem_drop_id);
      stale_match[s] = stale_valid && (line_q[s] == stale_line) && ((state_q[s] == RS_LOOKUP)
          || (state_q[s] == RS_ARQ) || (state_q[s] == RS_AR) || (state_q[s] == RS_DATA));
    end
  end

  // New read
  assign mem_trk_rd_ready = run && (is_free != '0);
  assign rd_fire = trk_mem_rd_valid && mem_trk_rd_ready;
  assign alloc_slot = slot_lowest(is_free);
  assign ar_free = !arvalid_q || axi_home_arready;
  assign fresh_go = !pwt_rd_hit && !pwt_rd_same_cycle;
  assign fresh_bypass = rd_fire && fresh_go && ar_free && (is_arq == '0);

  always_comb begin
    if (pwt_rd_hit || pwt_rd_same_cycle) begin
      alloc_state = RS_RECHECK;
    end else if (fresh_bypass) begin
      alloc_state = RS_AR;
    end else begin
      alloc_state = RS_ARQ;
    end
  end

  // Recheck, one read per cycle: pick and fetch its line, compare, then take the entry
  wf_rr_arb #(
      .N(READ_SLOTS)
  ) u_recheck_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (is_recheck),
      .grant      (recheck_grant),
      .grant_valid(recheck_grant_valid),
      .advance    (recheck_grant_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recheck_valid_q <= 1'b0;
      lookup_valid_q  <= 1'b0;
    end else begin
      recheck_valid_q <= recheck_grant_valid;
      lookup_valid_q  <= recheck_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (recheck_grant_valid) begin
      recheck_slot_q <= slot_onehot_idx(recheck_grant);
      recheck_line_q <= line_q[slot_onehot_idx(recheck_grant)];
    end
    if (recheck_valid_q) begin
      lookup_slot_q <= recheck_slot_q;
    end
  end

  assign recheck_line = recheck_line_q;

  // AR queue
  wf_rr_arb #(
      .N(READ_SLOTS)
  ) u_arq_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (is_arq),
      .grant      (arq_grant),
      .grant_valid(arq_grant_valid),
      .advance    (arq_load)
  );

  assign arq_load = arq_grant_valid && ar_free;
  assign arq_slot = slot_onehot_idx(arq_grant);
  assign ar_fire  = arvalid_q && axi_home_arready;

  // Slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < READ_SLOTS; s++) begin
        state_q[s] <= RS_FREE;
      end
      dropped_q <= '0;
      beat_q    <= '0;
      err_q     <= '0;
      stale_q   <= '0;
    end else begin
      for (int s = 0; s < READ_SLOTS; s++) begin
        unique case (state_q[s])
          RS_FREE: begin
            if (rd_fire && (alloc_slot == rd_slot_t'(s))) begin
              state_q[s] <= alloc_state;
            end
          end
          RS_WAIT: begin
            if (released[s]) begin
              state_q[s] <= RS_RECHECK;
            end
          end
          RS_RECHECK: begin
            if (recheck_grant[s]) begin
              state_q[s] <= RS_LOOKUP;
            end
          end
          RS_LOOKUP: begin
            if (lookup_valid_q && (lookup_slot_q == rd_slot_t'(s))) begin
              state_q[s] <= pwt_recheck_hit ? RS_WAIT : RS_ARQ;
            end
          end
          RS_ARQ: begin
            if (arq_load && arq_grant[s]) begin
              state_q[s] <= RS_AR;
            end
          end
          RS_AR: begin
            if (ar_fire && (ar_slot_q == rd_slot_t'(s))) begin
              state_q[s] <= RS_DATA;
            end
          end
          RS_DATA: begin
            if (head_done && (head_slot == rd_slot_t'(s))) begin
              state_q[s] <= RS_FREE;
            end
          end
          default: begin
            state_q[s] <= RS_FREE;
          end
        endcase

        if (rd_fire && is_free[s] && (alloc_slot == rd_slot_t'(s))) begin
          dropped_q[s] <= 1'b0;
          beat_q[s]    <= 1'b0;
          err_q[s]     <= 1'b0;
          stale_q[s]   <= 1'b0;
        end else begin
          if (drop_match[s]) begin
            dropped_q[s] <= 1'b1;
          end
          if (stale_match[s]) begin
            stale_q[s] <= 1'b1;
          end
          if (r_fire && (r_slot == rd_slot_t'(s)) && (state_q[s] == RS_DATA)) begin
            beat_q[s] <= !beat_q[s];
            err_q[s]  <= err_q[s] || r_err;
          end
        end
      end
    end
  end

  // Slot payload
  always_ff @(posedge clk) begin
    for (int s = 0; s < READ_SLOTS; s++) begin
      if (rd_fire && is_free[s] && (alloc_slot == rd_slot_t'(s))) begin
        trk_id_q[s]    <= trk_mem_rd.trk_id;
        line_q[s]      <= trk_mem_rd.line_addr;
        spec_q[s]      <= trk_mem_rd.spec;
        meta_only_q[s] <= trk_mem_rd.meta_only;
      end
      if (lookup_valid_q && (lookup_slot_q == rd_slot_t'(s)) && pwt_recheck_hit) begin
        wait_idx_q[s] <= pwt_recheck_wait_idx;
      end
    end
  end

  // AR register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arvalid_q <= 1'b0;
    end else if (ar_free) begin
      arvalid_q <= fresh_bypass || arq_load;
    end
  end

  always_ff @(posedge clk) begin
    if (fresh_bypass) begin
      ar_slot_q      <= alloc_slot;
      ar_line_q      <= trk_mem_rd.line_addr;
      ar_meta_only_q <= trk_mem_rd.meta_only;
    end else if (arq_load) begin
      ar_slot_q      <= arq_slot;
      ar_line_q      <= line_q[arq_slot];
      ar_meta_only_q <= meta_only_q[arq_slot];
    end
  end

  assign home_axi_arvalid = arvalid_q;
  assign home_axi_arid = AXI_ID_W'(ar_slot_q);
  assign home_axi_araddr = {ar_line_q, {LINE_OFS_W{1'b0}}};
  assign home_axi_arlen = ar_meta_only_q ? 8'd0 : 8'(BEATS - 1);
  assign home_axi_arsize = 3'($clog2(AXI_STRB_W));
  assign home_axi_arburst = 2'b01;
  assign home_axi_arcache = 4'b0011;
  assign home_axi_arprot = 3'b000;

  // Beats and the buffer-write head
  assign r_beat = beat_q[r_slot];
  assign head_live = (state_q[head_slot] == RS_DATA);
  assign head_trk_id = trk_id_q[head_slot];
  assign head_dropped     = dropped_q[head_slot] ||
      (trk_mem_drop_valid && (trk_mem_drop_id == trk_id_q[head_slot]));
  assign head_err = err_q[head_slot];
  assign head_line = line_q[head_slot];
  assign head_spec = spec_q[head_slot];
  assign head_meta_only = meta_only_q[head_slot];
  assign head_stale = stale_q[head_slot] || stale_match[head_slot];

endmodule
