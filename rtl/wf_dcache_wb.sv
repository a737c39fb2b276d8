// MD directory-cache writeback: dirty victim entries on their way to memory metadata.
// A victim pushed from D3 takes one of 64 entries and goes to the memory interface at once as
// a metadata-only write, which also holds later reads of its line until the B. Lookups take a
// line's state from here while its entry is valid. A line whose write failed twice is kept in
// the 8-entry holders-unknown table, like the line of a data write that failed twice while it
// was memory's only record of the line, and a ninth such line sets the sticky overflow flag.
module wf_dcache_wb
  import wf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic       push_valid,
    input  line_addr_t push_line,
    input  md_meta_t   push_meta,
    output logic       room,

    input  line_addr_t look_line,
    output logic       look_hit,
    output md_wb_idx_t look_idx,
    output md_meta_t   look_meta,
    output logic       look_unknown,

    input logic       take_valid,
    input md_wb_idx_t take_idx,

    input logic       clear_valid,
    input line_addr_t clear_line,

    output logic        wb_mem_wr_valid,
    output mem_wr_req_t wb_mem_wr,
    output md_wb_idx_t  wb_mem_wr_idx,
    input  logic        mem_wb_wr_ready,

    output logic       wb_trk_kill_valid,
    output line_addr_t wb_trk_kill_line,

    input logic        mem_wb_done_valid,
    input md_wb_done_t mem_wb_done,
    input logic        mem_wb_merged_valid,
    input md_wb_idx_t  mem_wb_merged_idx,
    input logic        mem_wb_lost_valid,
    input line_addr_t  mem_wb_lost_line,

    output logic       overflow,
    output logic       err_valid,
    output line_addr_t err_line
);

  localparam int unsigned HU_IDX_W = $clog2(MD_HU_ENTRIES);
  localparam int unsigned CNT_W = MD_WB_IDX_W + 1;

  // Free entries kept for the lookups in D0 to D3, each of which may push one
  localparam int unsigned ROOM_MIN = 4;

  logic       [         MD_WB_ENTRIES-1:0] valid_q;
  logic       [         MD_WB_ENTRIES-1:0] taken_q;
  line_addr_t [         MD_WB_ENTRIES-1:0] line_q;
  md_meta_t   [         MD_WB_ENTRIES-1:0] meta_q;
  logic       [                 CNT_W-1:0] used_q;

  logic       [         MD_HU_ENTRIES-1:0] hu_valid_q;
  line_addr_t [         MD_HU_ENTRIES-1:0] hu_line_q;
  logic                                    overflow_q;

  logic       [         MD_WB_ENTRIES-1:0] free_vec;
  logic       [         MD_WB_ENTRIES-1:0] alloc_vec;
  md_wb_idx_t                              alloc_idx;
  logic       [         MD_WB_ENTRIES-1:0] release_vec;
  logic       [         MD_WB_ENTRIES-1:0] match;
  logic       [         MD_HU_ENTRIES-1:0] hu_match;
  logic       [         MD_HU_ENTRIES-1:0] hu_clear;
  logic       [         MD_HU_ENTRIES-1:0] hu_free;
  logic       [              HU_IDX_W-1:0] hu_alloc_idx;
  logic                                    failed;
  line_addr_t                              failed_line;
  logic       [                       1:0] released;
  logic       [META_DATA_W+META_ECC_W-1:0] push_code;

  // Allocation, lowest free entry
  assign free_vec  = ~valid_q;
  assign alloc_vec = push_valid ? (free_vec & (~free_vec + 1'b1)) : '0;

  always_comb begin
    alloc_idx = '0;
    for (int unsigned entry = 0; entry < MD_WB_ENTRIES; entry++) begin
      if (alloc_vec[entry]) begin
        alloc_idx = alloc_idx | md_wb_idx_t'(entry);
      end
    end
  end

  assign room = (used_q <= CNT_W'(MD_WB_ENTRIES - ROOM_MIN));

  // Entries end at their B, or when a newer write of the line absorbed theirs
  always_comb begin
    release_vec = '0;
    if (mem_wb_done_valid) begin
      release_vec[mem_wb_done.idx] = 1'b1;
    end
    if (mem_wb_merged_valid) begin
      release_vec[mem_wb_merged_idx] = 1'b1;
    end
  end

  assign released = {mem_wb_merged_valid, mem_wb_done_valid};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      taken_q <= '0;
      used_q  <= '0;
    end else begin
      valid_q <= (valid_q & ~release_vec) | alloc_vec;
      taken_q <= (taken_q & ~alloc_vec) | ((take_valid ? MD_WB_ENTRIES'(1) << take_idx : '0));
      used_q  <= used_q + CNT_W'(push_valid) - CNT_W'(released[0]) - CNT_W'(released[1]);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < MD_WB_ENTRIES; entry++) begin
      if (alloc_vec[entry]) begin
        line_q[entry] <= push_line;
        meta_q[entry] <= push_meta;
      end
    end
  end

  // Metadata write and speculative-data kill, in the cycle the victim arrives
  wf_secded_enc #(
      .DATA_W(META_DATA_W)
  ) u_meta_enc (
      .data_in (push_meta),
      .code_out(push_code)
  );

  assign wb_mem_wr_valid = push_valid;
  assign wb_mem_wr = '{
          trk_id: '0,
          line_addr: push_line,
          be: '0,
          meta_valid: 1'b1,
          meta_only: 1'b1,
          meta: push_code
      };
  assign wb_mem_wr_idx = alloc_idx;
  assign wb_trk_kill_valid = push_valid;
  assign wb_trk_kill_line = push_line;

  // Lookup: a line has at most one entry that a lookup has not taken back
  always_comb begin
    for (int unsigned entry = 0; entry < MD_WB_ENTRIES; entry++) begin
      match[entry] = valid_q[entry] && !taken_q[entry] && (line_q[entry] == look_line);
    end
  end

  always_comb begin
    look_idx  = '0;
    look_meta = '0;
    for (int unsigned entry = 0; entry < MD_WB_ENTRIES; entry++) begin
      if (match[entry]) begin
        look_idx  = look_idx | md_wb_idx_t'(entry);
        look_meta = look_meta | meta_q[entry];
      end
    end
  end

  assign look_hit = (match != '0);

  // Holders-unknown table. Both sources come from one B, so they never meet.
  assign failed = (mem_wb_done_valid && mem_wb_done.failed) || mem_wb_lost_valid;
  assign failed_line = mem_wb_lost_valid ? mem_wb_lost_line : line_q[mem_wb_done.idx];

  always_comb begin
    for (int unsigned entry = 0; entry < MD_HU_ENTRIES; entry++) begin
      hu_match[entry] = hu_valid_q[entry] && (hu_line_q[entry] == look_line);
      hu_clear[entry] = clear_valid && hu_valid_q[entry] && (hu_line_q[entry] == clear_line);
    end
  end

  assign hu_free = ~hu_valid_q;

  always_comb begin
    hu_alloc_idx = '0;
    for (int entry = MD_HU_ENTRIES - 1; entry >= 0; entry--) begin
      if (hu_free[entry]) begin
        hu_alloc_idx = HU_IDX_W'(entry);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hu_valid_q <= '0;
      overflow_q <= 1'b0;
    end else begin
      hu_valid_q <= hu_valid_q & ~hu_clear;
      if (failed && (hu_free != '0)) begin
        hu_valid_q[hu_alloc_idx] <= 1'b1;
      end
      if (failed && (hu_free == '0)) begin
        overflow_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (failed && (hu_free != '0)) begin
      hu_line_q[hu_alloc_idx] <= failed_line;
    end
  end

  assign look_unknown = (hu_match != '0) || overflow_q;
  assign overflow = overflow_q;

  // Every failed line is logged, the overflow too
  assign err_valid = failed;
  assign err_line = failed_line;

  // Writes are guaranteed room by the reservation in the memory interface
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_ready;
  assign unused_ready = mem_wb_wr_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
