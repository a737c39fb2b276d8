// Wainfleet-HN shared definitions
package wf_pkg;

  // Variants
  typedef enum logic {
    VAR_SF = 1'b0,
    VAR_MD = 1'b1
  } variant_e;

  // Addresses
  localparam int unsigned ADDR_W = 48;
  localparam int unsigned LINE_OFS_W = 6;
  localparam int unsigned LINE_ADDR_W = ADDR_W - LINE_OFS_W;
  localparam int unsigned SLICE_W = 4;
  localparam int unsigned SLICE_LSB = 6;
  localparam int unsigned LINE_BYTES = 64;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [SLICE_W-1:0] slice_id_t;

  // Agents and transactions
  localparam int unsigned NUM_CACHE_AGENTS = 16;
  localparam int unsigned NUM_IO_AGENTS = 2;
  localparam int unsigned NUM_AGENTS = NUM_CACHE_AGENTS + NUM_IO_AGENTS;
  localparam int unsigned AGENT_W = 5;
  localparam int unsigned IO_AGENT_BASE = NUM_CACHE_AGENTS;
  localparam int unsigned AGENT_TXN_W = 8;
  localparam int unsigned IO_SEQ_W = 8;
  localparam int unsigned IO_MAX_OUTSTANDING = wf_cfg_pkg::IO_WRITE_WINDOW;

  typedef logic [AGENT_W-1:0] agent_id_t;
  localparam agent_id_t HOME_ID = 5'd31;
  typedef logic [AGENT_TXN_W-1:0] agent_txn_t;
  typedef logic [NUM_CACHE_AGENTS-1:0] agent_vec_t;
  typedef logic [IO_SEQ_W-1:0] io_seq_t;

  // Tracker
  localparam int unsigned TRK_ENTRIES = wf_cfg_pkg::TRK_ENTRIES;
  localparam int unsigned TRK_ID_W = $clog2(TRK_ENTRIES);
  localparam int unsigned TRK_CNT_W = TRK_ID_W + 1;
  typedef logic [TRK_ID_W-1:0] trk_id_t;
  typedef logic [TRK_ENTRIES-1:0] trk_vec_t;

  // Tracker entry pools: reserved entries per pool, the rest shared
  typedef enum logic [2:0] {
    POOL_SHARED = 3'd0,
    POOL_VICTIM = 3'd1,
    POOL_IO0 = 3'd2,
    POOL_IO1 = 3'd3,
    POOL_EVICT = 3'd4
  } pool_e;
  localparam int unsigned NUM_POOLS = 5;
  localparam int unsigned RSV_VICTIM = wf_cfg_pkg::RSV_VICTIM;
  localparam int unsigned RSV_IO = wf_cfg_pkg::RSV_IO;
  localparam int unsigned RSV_EVICT = wf_cfg_pkg::RSV_EVICT;
  localparam int unsigned GRANT_CAP = wf_cfg_pkg::GRANT_CAP;
  localparam int unsigned POOL_SHARED_SIZE = TRK_ENTRIES - RSV_VICTIM - 2 * RSV_IO - RSV_EVICT;

  // Request classes, each with its own REQ credits and queue. I/O reads share the IO queue but
  // are retried and granted as a class of their own, so CLS_IO_READ appears on the retry path only.
  typedef enum logic [1:0] {
    CLS_VICTIM = 2'd0,
    CLS_COH = 2'd1,
    CLS_IO = 2'd2,
    CLS_IO_READ = 2'd3
  } req_class_e;
  localparam int unsigned NUM_CLS = 3;

  // Retry pools: Victims, coherent requests, the writes of each I/O agent, and I/O reads
  typedef enum logic [2:0] {
    RPOOL_VICTIM = 3'd0,
    RPOOL_COH = 3'd1,
    RPOOL_IO0 = 3'd2,
    RPOOL_IO1 = 3'd3,
    RPOOL_IO_READ = 3'd4
  } req_pool_e;
  localparam int unsigned NUM_RPOOLS = 5;

  function automatic req_class_e retry_class_of(req_pool_e rpool);
    case (rpool)
      RPOOL_VICTIM: return CLS_VICTIM;
      RPOOL_COH: return CLS_COH;
      RPOOL_IO_READ: return CLS_IO_READ;
      default: return CLS_IO;
    endcase
  endfunction

  // Memory side
  localparam int unsigned READ_SLOTS = wf_cfg_pkg::READ_SLOTS;
  localparam int unsigned READ_SLOT_W = $clog2(READ_SLOTS);
  localparam int unsigned MEM_WQ_ENTRIES = wf_cfg_pkg::MEM_WQ_ENTRIES;
  localparam int unsigned MEM_WR_PENDING = wf_cfg_pkg::MEM_WR_PENDING;
  localparam int unsigned EVICT_SLOTS = wf_cfg_pkg::EVICT_SLOTS;
  localparam int unsigned MD_WB_ENTRIES = wf_cfg_pkg::MD_WB_ENTRIES;

  // A write's AWID is its pending-write entry, which serves the data writes and, beside them,
  // the eviction placeholders (SF) or the metadata writebacks (MD). An ARID is a read slot.
  localparam int unsigned WR_ID_SPACE =
      MEM_WR_PENDING + ((MD_WB_ENTRIES > EVICT_SLOTS) ? MD_WB_ENTRIES : EVICT_SLOTS);

  // Data path
  localparam int unsigned DATA_W = 256;
  localparam int unsigned BE_W = DATA_W / 8;
  localparam int unsigned BEATS = 2;
  localparam int unsigned BUF_BANKS = 2 * BEATS;
  localparam int unsigned PARITY_W = BE_W;
  typedef logic [DATA_W-1:0] beat_data_t;
  typedef logic [BE_W-1:0] beat_be_t;
  typedef logic [LINE_BYTES-1:0] line_be_t;

  // Fabric queue depths, credits handed out after reset
  localparam int unsigned REQ_Q_DEPTH = 8;
  localparam int unsigned RSP_IN_DEPTH = 8;
  localparam int unsigned DAT_IN_DEPTH = 8;
  localparam int unsigned OUT_CRD_W = 6;

  // Grants that may go ahead of a waiting RetryAck on the retry path
  localparam int unsigned RETRY_ACK_WAIT = 2;

  // Cycles a Victim or coherent class head waits for an entry before its RetryAck, and the first
  // cycles of that wait in which a Victim head gives way to a coherent head that is waiting too
  localparam int unsigned RETRY_HOLD = 32;
  localparam int unsigned VICTIM_YIELD = 4;
  localparam int unsigned ACK_CNT_W = 5;
  typedef logic [ACK_CNT_W-1:0] ack_cnt_t;

  // AXI4 master
  localparam int unsigned AXI_ID_W = $clog2((WR_ID_SPACE > READ_SLOTS) ? WR_ID_SPACE : READ_SLOTS);
  localparam int unsigned AXI_ADDR_W = ADDR_W;
  localparam int unsigned AXI_DATA_W = DATA_W;
  localparam int unsigned AXI_STRB_W = BE_W;
  localparam int unsigned META_W = 24;
  localparam int unsigned AXI_AWUSER_W = META_W;
  localparam int unsigned AXI_WUSER_W = 1;
  localparam int unsigned AXI_RUSER_W = META_W + 1;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // Cache and grant states
  typedef enum logic [1:0] {
    GS_I = 2'd0,
    GS_S = 2'd1,
    GS_E = 2'd2,
    GS_M = 2'd3
  } grant_state_e;

  // Directory states
  typedef enum logic [1:0] {
    DIR_I = 2'd0,
    DIR_S = 2'd1,
    DIR_E = 2'd2
  } dir_state_e;

  // REQ channel
  typedef enum logic [3:0] {
    REQ_READ_SHARED = 4'd0,
    REQ_READ_UNIQUE = 4'd1,
    REQ_UPGRADE = 4'd2,
    REQ_VICTIM_CLEAN = 4'd3,
    REQ_VICTIM_DIRTY = 4'd4,
    REQ_ATOMIC = 4'd5,
    REQ_IO_READ = 4'd6,
    REQ_IO_WRITE = 4'd7,
    REQ_IO_WRITE_PARTIAL = 4'd8
  } req_opcode_e;

  typedef enum logic [2:0] {
    ATM_ADD = 3'd0,
    ATM_SWAP = 3'd1,
    ATM_CAS = 3'd2,
    ATM_SMIN = 3'd3,
    ATM_SMAX = 3'd4,
    ATM_UMIN = 3'd5,
    ATM_UMAX = 3'd6
  } atomic_op_e;

  typedef struct packed {
    req_opcode_e opcode;
    agent_id_t src;
    agent_txn_t txn;
    addr_t addr;
    atomic_op_e atomic_op;
    io_seq_t io_seq;
    logic granted;
  } req_msg_t;

  // SNP channel
  typedef enum logic [2:0] {
    SNP_FWD_SHARED = 3'd0,
    SNP_FWD_UNIQUE = 3'd1,
    SNP_FWD_ONCE = 3'd2,
    SNP_INV = 3'd3,
    SNP_INV_WB = 3'd4
  } snp_opcode_e;

  typedef struct packed {
    agent_id_t tgt;
    snp_opcode_e opcode;
    line_addr_t line_addr;
    trk_id_t home_txn;
    agent_id_t req_agent;
    agent_txn_t req_txn;
    grant_state_e state;
    ack_cnt_t ack_cnt;
  } snp_msg_t;

  // RSP channel
  typedef enum logic [3:0] {
    RSP_COMP_ACK = 4'd0,
    RSP_SNP_RESP = 4'd1,
    RSP_INV_ACK = 4'd2,
    RSP_UPG_ACK = 4'd3,
    RSP_UPG_FAIL = 4'd4,
    RSP_VIC_ACK = 4'd5,
    RSP_COMP = 4'd6,
    RSP_DATA_PULL = 4'd7,
    RSP_ERR = 4'd8
  } rsp_opcode_e;

  typedef struct packed {
    agent_id_t src;
    agent_id_t tgt;
    rsp_opcode_e opcode;
    agent_txn_t txn;
    trk_id_t home_txn;
    grant_state_e state;
    ack_cnt_t ack_cnt;
  } rsp_msg_t;

  // DAT channel
  typedef enum logic [1:0] {
    DAT_COMP_DATA = 2'd0,
    DAT_FWD_DATA = 2'd1,
    DAT_SNP_RESP_DATA = 2'd2,
    DAT_WR_DATA = 2'd3
  } dat_opcode_e;

  typedef struct packed {
    agent_id_t src;
    agent_id_t tgt;
    dat_opcode_e opcode;
    agent_txn_t txn;
    trk_id_t home_txn;
    logic beat;
    grant_state_e state;
    ack_cnt_t ack_cnt;
    logic poison;
    beat_be_t be;
    beat_data_t data;
  } dat_msg_t;

  // Retry path
  typedef enum logic {
    RTY_RETRY_ACK = 1'b0,
    RTY_CREDIT_GRANT = 1'b1
  } retry_opcode_e;

  typedef struct packed {
    retry_opcode_e opcode;
    agent_id_t tgt;
    agent_txn_t txn;
    req_class_e cls;
  } retry_msg_t;

  // SF directory geometry
  localparam int unsigned SF_SETS = 2048;
  localparam int unsigned SF_WAYS = 12;
  localparam int unsigned SF_SET_W = 11;
  localparam int unsigned SF_WAY_W = 4;
  localparam int unsigned SF_TAG_W = 27;
  localparam int unsigned DIR_BANKS = 8;
  localparam int unsigned DIR_BANK_W = 3;
  localparam int unsigned SF_ROWS = SF_SETS / DIR_BANKS;
  localparam int unsigned SF_ROW_ADDR_W = 8;
  localparam int unsigned SF_ENTRY_DATA_W = SF_TAG_W + 2 + NUM_CACHE_AGENTS;
  localparam int unsigned SF_ENTRY_ECC_W = 7;
  localparam int unsigned SF_ENTRY_W = SF_ENTRY_DATA_W + SF_ENTRY_ECC_W;
  localparam int unsigned SF_PLRU_W = SF_WAYS - 1;
  localparam int unsigned SF_ROWMETA_DATA_W = SF_PLRU_W + 1;
  localparam int unsigned SF_ROWMETA_ECC_W = 6;
  localparam int unsigned SF_ROWMETA_W = SF_ROWMETA_DATA_W + SF_ROWMETA_ECC_W;
  localparam int unsigned SF_ROW_USED_W = SF_WAYS * SF_ENTRY_W + SF_ROWMETA_W;
  localparam int unsigned SF_ROW_W = 768;
  localparam int unsigned DIR_INIT_CYCLES = SF_ROWS;

  // A parked lookup's replay gives D0 to arriving lookups for at most this many cycles and then
  // takes it anyway, so replays cannot starve. We take the tracker size because a burst of one
  // new head per cycle that no completion relieves fills the tracker in that time.
  localparam int unsigned DIR_REPLAY_WAIT = TRK_ENTRIES;

  typedef logic [SF_SET_W-1:0] sf_set_t;
  typedef logic [SF_TAG_W-1:0] sf_tag_t;
  typedef logic [SF_WAY_W-1:0] sf_way_t;
  typedef logic [SF_WAYS-1:0] sf_way_vec_t;

  typedef struct packed {
    sf_tag_t tag;
    dir_state_e state;
    agent_vec_t vec;
  } sf_entry_t;

  typedef struct packed {
    logic degraded;
    logic [SF_PLRU_W-1:0] plru;
  } sf_rowmeta_t;

  // MD directory cache geometry and memory metadata
  localparam int unsigned MD_SETS = 512;
  localparam int unsigned MD_WAYS = 8;
  localparam int unsigned MD_SET_W = 9;
  localparam int unsigned MD_WAY_W = 3;
  localparam int unsigned MD_TAG_W = 29;
  localparam int unsigned MD_ROWS = MD_SETS / DIR_BANKS;
  localparam int unsigned MD_ENTRY_DATA_W = MD_TAG_W + 2 + NUM_CACHE_AGENTS + 1;
  localparam int unsigned MD_ENTRY_ECC_W = 7;
  localparam int unsigned MD_ROW_W = 512;
  localparam int unsigned META_DATA_W = 2 + NUM_CACHE_AGENTS;
  localparam int unsigned META_ECC_W = META_W - META_DATA_W;

  typedef struct packed {
    logic [MD_TAG_W-1:0] tag;
    dir_state_e state;
    agent_vec_t vec;
    logic dirty;
  } md_entry_t;

  typedef struct packed {
    dir_state_e state;
    agent_vec_t vec;
  } md_meta_t;

  localparam int unsigned MD_ROW_ADDR_W = 6;
  localparam int unsigned MD_ENTRY_W = MD_ENTRY_DATA_W + MD_ENTRY_ECC_W;
  localparam int unsigned MD_ROW_USED_W = MD_WAYS * MD_ENTRY_W + SF_ROWMETA_W;
  localparam int unsigned MD_INIT_CYCLES = MD_ROWS;
  localparam int unsigned MD_WB_IDX_W = $clog2(MD_WB_ENTRIES);
  localparam int unsigned MD_HU_ENTRIES = 8;

  typedef logic [MD_SET_W-1:0] md_set_t;
  typedef logic [MD_TAG_W-1:0] md_tag_t;
  typedef logic [MD_WAY_W-1:0] md_way_t;
  typedef logic [MD_WAYS-1:0] md_way_vec_t;
  typedef logic [MD_WB_IDX_W-1:0] md_wb_idx_t;

  // Metadata write of one writeback entry finished: B okay, failed after its retry, or
  // combined into a newer write of the line
  typedef struct packed {
    md_wb_idx_t idx;
    logic       failed;
  } md_wb_done_t;

  // Set index. The line's slice bits are the same for every lookup, so the index takes the bits
  // above them and folds the tag's low bits in. The bank is the index's low three bits, and the
  // upper three-bit groups of the index are folded into it, so a stream at any power-of-two
  // stride visits all eight banks in eight lines. Without that fold an 8 KB stride stays in one
  // bank for 64 lines and runs at half rate. The bank fold is its own inverse.
  function automatic md_set_t md_set_fold(md_set_t index);
    return {index[8:3], index[2:0] ^ index[5:3] ^ index[8:6]};
  endfunction

  function automatic md_set_t md_set_of(line_addr_t line_addr);
    return md_set_fold(line_addr[12:4] ^ line_addr[21:13]);
  endfunction

  function automatic md_tag_t md_tag_of(line_addr_t line_addr);
    return line_addr[41:13];
  endfunction

  // Line of a cached entry, with the slice bits taken from any line of this slice
  function automatic line_addr_t md_line_of(md_tag_t tag, md_set_t set, line_addr_t slice_line);
    return {tag, md_set_fold(set) ^ tag[8:0], slice_line[3:0]};
  endfunction

  // SF set index, folded like the MD one. An 8 KB stride would otherwise stay in one bank for
  // 256 lines.
  function automatic sf_set_t sf_set_fold(sf_set_t index);
    return {index[10:3], index[2:0] ^ index[5:3] ^ index[8:6] ^ {1'b0, index[10:9]}};
  endfunction

  function automatic sf_set_t sf_set_of(line_addr_t line_addr);
    return sf_set_fold(line_addr[14:4] ^ line_addr[25:15]);
  endfunction

  function automatic sf_tag_t sf_tag_of(line_addr_t line_addr);
    return line_addr[41:15];
  endfunction

  // Line of a directory entry, with the slice bits taken from any line of this slice
  function automatic line_addr_t sf_line_of(sf_tag_t tag, sf_set_t set, line_addr_t slice_line);
    return {tag, sf_set_fold(set) ^ tag[SF_SET_W-1:0], slice_line[SLICE_W-1:0]};
  endfunction

  function automatic slice_id_t slice_of(line_addr_t line_addr);
    return line_addr[SLICE_LSB-LINE_OFS_W+:SLICE_W];
  endfunction

  // Ingress to tracker
  typedef struct packed {
    req_msg_t msg;
    req_class_e cls;
    req_pool_e rpool;
  } ing_req_t;

  // Tracker to directory pipeline
  typedef struct packed {
    trk_id_t trk_id;
    req_opcode_e opcode;
    agent_id_t req_agent;
    agent_txn_t req_txn;
    line_addr_t line_addr;
  } dir_lookup_t;

  // Outcome of one commit at D3
  typedef struct packed {
    trk_id_t trk_id;
    req_opcode_e opcode;
    agent_id_t req_agent;
    agent_txn_t req_txn;
    line_addr_t line_addr;
    logic hit;
    sf_set_t set;
    sf_way_t way;
    dir_state_e prev_state;
    agent_vec_t prev_vec;
    dir_state_e next_state;
    agent_vec_t next_vec;
    logic mem_data;
    grant_state_e grant_state;
    ack_cnt_t ack_cnt;
    logic fwd;
    snp_opcode_e fwd_opcode;
    agent_id_t fwd_tgt;
    agent_vec_t inv_vec;
    agent_vec_t invwb_vec;
    logic rsp;
    rsp_opcode_e rsp_opcode;
    logic data_rsp;
    logic pull;
    logic compack;
    logic mem_write;
    logic holders_unknown;
  } dir_result_t;

  // Tracker and memory interface
  typedef struct packed {
    trk_id_t trk_id;
    line_addr_t line_addr;
    logic spec;
    logic meta_only;
  } mem_rd_req_t;

  typedef struct packed {
    trk_id_t trk_id;
    line_addr_t line_addr;
    line_be_t be;
    logic meta_valid;
    logic meta_only;
    logic [META_W-1:0] meta;
  } mem_wr_req_t;

  typedef struct packed {
    trk_id_t trk_id;
    logic err;
  } mem_trk_evt_t;

  // A stale read was overtaken by a metadata write of its line created after it was issued
  typedef struct packed {
    trk_id_t trk_id;
    logic err;
    logic stale;
    logic meta_only;
    logic [META_W-1:0] meta;
  } mem_meta_t;

  // Data buffer ports
  typedef struct packed {
    trk_id_t slot;
    logic beat;
    beat_be_t be;
    logic poison;
    beat_data_t data;
  } buf_wr_t;

  typedef struct packed {
    trk_id_t slot;
    logic beat;
  } buf_rd_t;

  typedef struct packed {
    logic poison;
    beat_data_t data;
  } buf_rdata_t;

  // Inbound DAT beat written to its slot
  typedef struct packed {
    trk_id_t trk_id;
    dat_opcode_e opcode;
    agent_id_t src;
    logic beat;
    logic poison;
  } dat_done_t;

  // Eviction created at D3 (SF). Its tracker entry, held ready by the tracker, only lends the
  // eviction its data buffer slot and takes no part in line chains or lookups.
  typedef struct packed {
    trk_id_t trk_id;
    line_addr_t line_addr;
    dir_state_e state;
    agent_vec_t vec;
  } evict_req_t;

  // Tracker entries held ready for evictions: D2 of one lookup and D3 of the one ahead can
  // each take one in the same cycle
  localparam int unsigned EVC_HELD = 2;
  localparam int unsigned EVC_HELD_CNT_W = $clog2(EVC_HELD + 1);
  localparam int unsigned EVC_CNT_W = $clog2(EVICT_SLOTS + 1);

  // Snoop engine to tracker: every home-collected response is in
  typedef struct packed {
    trk_id_t trk_id;
    logic dirty;
  } snp_done_t;

  // Tracker to egress: one data response of two beats from a slot
  typedef struct packed {
    trk_id_t slot;
    agent_id_t tgt;
    agent_txn_t txn;
    dat_opcode_e opcode;
    grant_state_e state;
    ack_cnt_t ack_cnt;
  } dat_rsp_req_t;

  // Atomics unit. Rows of the operand table are taken when an atomic's DATA_PULL goes out and
  // freed when its transaction completes.
  localparam int unsigned ATM_ROWS = 16;
  localparam int unsigned ATM_ROW_W = $clog2(ATM_ROWS);
  localparam int unsigned ATM_WORD_W = 64;
  localparam int unsigned ATM_OP_W = 3;
  typedef logic [ATM_WORD_W-1:0] atm_word_t;
  typedef logic [ATM_OP_W-1:0] atm_op_t;
  typedef logic [LINE_OFS_W-1:0] line_ofs_t;

  typedef struct packed {
    trk_id_t trk_id;
    atm_op_t op;
    line_ofs_t offset;
    line_addr_t line_addr;
    agent_id_t agent;
  } atm_alloc_t;

  typedef struct packed {
    trk_id_t trk_id;
    logic err;
  } atm_done_t;

  // I/O write ordering, io_agent is the agent number less IO_AGENT_BASE
  localparam int unsigned IO_AGENT_W = 1;
  typedef logic [IO_AGENT_W-1:0] io_agent_t;

  typedef struct packed {
    trk_id_t trk_id;
    io_agent_t io_agent;
    io_seq_t seq;
    logic partial;
  } io_arrive_t;

  // Errors
  typedef enum logic [2:0] {
    ERR_SLICE = 3'd0,
    ERR_PROTO = 3'd1,
    ERR_DIR_CE = 3'd2,
    ERR_DIR_UE = 3'd3,
    ERR_AXI_RD = 3'd4,
    ERR_AXI_WR = 3'd5,
    ERR_BUF_PAR = 3'd6,
    ERR_META = 3'd7
  } err_class_e;
  localparam int unsigned NUM_ERR_CLS = 8;

  typedef struct packed {
    logic [NUM_ERR_CLS-1:0] hit;
    line_addr_t line_addr;
    agent_id_t agent;
  } err_evt_t;

  // Event counters
  typedef enum logic [3:0] {
    PERF_REQ_ACCEPT = 4'd0,
    PERF_REQ_RETRY = 4'd1,
    PERF_CREDIT_GRANT = 4'd2,
    PERF_DIR_HIT = 4'd3,
    PERF_DIR_MISS = 4'd4,
    PERF_SNP_FWD = 4'd5,
    PERF_SNP_INV = 4'd6,
    PERF_MEM_READ = 4'd7,
    PERF_MEM_WRITE = 4'd8,
    PERF_SPEC_DROP = 4'd9,
    PERF_DIR_PARK = 4'd10,
    PERF_EVICT = 4'd11,
    PERF_DIR_PASS = 4'd12
  } perf_event_e;
  localparam int unsigned NUM_PERF = 13;
  typedef logic [NUM_PERF-1:0] perf_vec_t;

  // Checked register file rows. Column c of a row, check bits included, belongs to group c
  // modulo RF_CHECK_W, and each group has even parity. With the check bits in adjacent columns,
  // any RF_CHECK_W adjacent columns hold one bit of every group, so an upset of up to RF_CHECK_W
  // adjacent bits is seen.
  localparam int unsigned RF_ROW_W = 64;
  localparam int unsigned RF_CHECK_W = 5;

  function automatic logic [RF_CHECK_W-1:0] rf_group_parity(logic [RF_ROW_W-1:0] row);
    logic [RF_CHECK_W-1:0] parity;
    parity = '0;
    for (int unsigned column = 0; column < RF_ROW_W; column++) begin
      parity[column%RF_CHECK_W] = parity[column%RF_CHECK_W] ^ row[column];
    end
    return parity;
  endfunction

  // The data with its group parities in the RF_CHECK_W columns from check_at, which must be zero
  // in the data
  function automatic logic [RF_ROW_W-1:0] rf_with_check(logic [RF_ROW_W-1:0] data,
                                                        int unsigned check_at);
    logic [RF_CHECK_W-1:0] parity;
    logic [  RF_ROW_W-1:0] row;
    parity = rf_group_parity(data);
    row = data;
    for (int unsigned column = check_at; column < check_at + RF_CHECK_W; column++) begin
      row[column] = parity[column%RF_CHECK_W];
    end
    return row;
  endfunction

  // Configuration from the registers
  typedef struct packed {
    logic md_enable;
    logic inject_ce;
    logic inject_ue;
    logic inject_meta;
    logic inject_park;
    logic inject_io_be;
    logic inject_wq_be;
    logic inject_commit;
    logic inject_dmeta;
    logic inject_wait;
    logic [NUM_ERR_CLS-1:0] irq_enable;
  } cfg_t;

endpackage
