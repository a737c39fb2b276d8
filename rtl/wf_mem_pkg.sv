// Memory interface internal types
package wf_mem_pkg;
  import wf_pkg::*;

  // Pending-write table: one entry per write from acceptance to B and per placeholder. SF adds
  // the eviction placeholders to the tracker's writes, MD its metadata writebacks. The entry
  // index is the AWID, so the ID space is sized for the larger variant.
  localparam int unsigned PWT_ENTRIES_SF = MEM_WR_PENDING + EVICT_SLOTS;
  localparam int unsigned PWT_ENTRIES_MD = MEM_WR_PENDING + MD_WB_ENTRIES;
  localparam int unsigned PWT_ENTRIES =
      (PWT_ENTRIES_MD > PWT_ENTRIES_SF) ? PWT_ENTRIES_MD : PWT_ENTRIES_SF;
  localparam int unsigned MD_CNT_W = $clog2(MD_WB_ENTRIES + 1);
  localparam int unsigned PWT_IDX_W = $clog2(PWT_ENTRIES);
  localparam int unsigned PEND_CNT_W = $clog2(MEM_WR_PENDING + 1);
  localparam int unsigned WQ_IDX_W = $clog2(MEM_WQ_ENTRIES);
  localparam int unsigned WQ_CNT_W = $clog2(MEM_WQ_ENTRIES + 1);
  localparam int unsigned MERGE_Q_DEPTH = 4;
  localparam int unsigned MERGE_CNT_W = 3;
  localparam int unsigned R_Q_DEPTH = 4;
  localparam int unsigned W_Q_DEPTH = 4;

  typedef logic [PWT_IDX_W-1:0] pwt_idx_t;
  typedef logic [PWT_ENTRIES-1:0] pwt_vec_t;
  typedef logic [WQ_IDX_W-1:0] wq_idx_t;
  typedef logic [MEM_WQ_ENTRIES-1:0] wq_vec_t;
  typedef logic [READ_SLOT_W-1:0] rd_slot_t;
  typedef logic [READ_SLOTS-1:0] rd_slot_vec_t;
  typedef logic [MERGE_CNT_W-1:0] merge_cnt_t;

  // Entry freed by a B, a consumed placeholder or a cancelled one, for the reads waiting on it
  localparam int unsigned PWT_RELEASES = 3;

  typedef struct packed {
    logic     valid;
    pwt_idx_t idx;
  } pwt_release_t;

  typedef enum logic [1:0] {
    PWT_FREE   = 2'd0,
    PWT_HOLD   = 2'd1,
    PWT_QUEUED = 2'd2,
    PWT_ISSUED = 2'd3
  } pwt_state_e;

  // Read slot life: wait on a write entry, recheck, queue for AR, sit in AR, collect beats
  typedef enum logic [2:0] {
    RS_FREE    = 3'd0,
    RS_WAIT    = 3'd1,
    RS_RECHECK = 3'd2,
    RS_LOOKUP  = 3'd3,
    RS_ARQ     = 3'd4,
    RS_AR      = 3'd5,
    RS_DATA    = 3'd6
  } rd_state_e;

  // Newer write's bytes copied into the older queued write's slot
  typedef struct packed {
    trk_id_t  src_slot;
    trk_id_t  dst_slot;
    line_be_t be;
    wq_idx_t  dst_wq;
  } merge_op_t;

  // Issued write waiting for its W beats: its write-queue entry, or none if metadata only
  typedef struct packed {
    logic    meta_only;
    wq_idx_t wq;
  } w_order_t;

  // R beat waiting for its buffer write
  typedef struct packed {
    rd_slot_t          slot;
    logic              beat;
    logic              last;
    logic              poison;
    logic [META_W-1:0] meta;
    beat_data_t        data;
  } r_beat_t;

  // W beat ready for the channel
  typedef struct packed {
    logic       last;
    logic       poison;
    beat_be_t   strb;
    beat_data_t data;
  } w_beat_t;

  function automatic pwt_idx_t pwt_lowest(pwt_vec_t vec);
    pwt_idx_t idx;
    idx = '0;
    for (int i = PWT_ENTRIES - 1; i >= 0; i--) begin
      if (vec[i]) begin
        idx = pwt_idx_t'(i);
      end
    end
    return idx;
  endfunction

  function automatic pwt_idx_t pwt_highest(pwt_vec_t vec);
    pwt_idx_t idx;
    idx = '0;
    for (int i = 0; i < PWT_ENTRIES; i++) begin
      if (vec[i]) begin
        idx = pwt_idx_t'(i);
      end
    end
    return idx;
  endfunction

  // Index of a one-hot vector
  function automatic pwt_idx_t pwt_onehot_idx(pwt_vec_t vec);
    pwt_idx_t idx;
    idx = '0;
    for (int i = 0; i < PWT_ENTRIES; i++) begin
      if (vec[i]) begin
        idx |= pwt_idx_t'(i);
      end
    end
    return idx;
  endfunction

  function automatic wq_idx_t wq_lowest(wq_vec_t vec);
    wq_idx_t idx;
    idx = '0;
    for (int i = MEM_WQ_ENTRIES - 1; i >= 0; i--) begin
      if (vec[i]) begin
        idx = wq_idx_t'(i);
      end
    end
    return idx;
  endfunction

  function automatic rd_slot_t slot_lowest(rd_slot_vec_t vec);
    rd_slot_t idx;
    idx = '0;
    for (int i = READ_SLOTS - 1; i >= 0; i--) begin
      if (vec[i]) begin
        idx = rd_slot_t'(i);
      end
    end
    return idx;
  endfunction

  function automatic rd_slot_t slot_onehot_idx(rd_slot_vec_t vec);
    rd_slot_t idx;
    idx = '0;
    for (int i = 0; i < READ_SLOTS; i++) begin
      if (vec[i]) begin
        idx |= rd_slot_t'(i);
      end
    end
    return idx;
  endfunction

endpackage
