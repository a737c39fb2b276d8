// Functional coverage of commits and messages. The crosses follow the metric of "Using a Formal
// Specification and a Model Checker to Monitor and Guide Simulation", section "Coverage Metric on
// Formal Spec": tracker state, lookup result, directory state and message type.

// The members generated for a covergroup are linted as unused and hidden
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off VARHIDDEN */
module wf_tb_cov
  import wf_pkg::*;
  import wf_tb_ref_model::*;
();

  // Occupancy bands of the tracker, the last one reaching into the reserves. At full size they
  // start at 16 and 64 entries, and a small configuration draws them below its shared pool.
  localparam int OCC_BUSY = TRK_ENTRIES / 8;
  localparam int OCC_HEAVY = (TRK_ENTRIES / 2 < POOL_SHARED_SIZE - OCC_BUSY) ? TRK_ENTRIES / 2 :
      POOL_SHARED_SIZE - OCC_BUSY;

  // Commit: tracker state (chain depth, occupancy) by lookup result, directory state and request
  covergroup cg_commit with function sample (
      int commit_depth,
      int commit_occupancy,
      bit commit_hit,
      dir_state_e commit_state,
      req_opcode_e commit_opcode,
      int commit_row
  );
    cp_depth: coverpoint commit_depth {
      bins head_alone = {0}; bins one_waiter = {1}; bins many_waiters = {[2 : $]};
    }
    cp_occupancy: coverpoint commit_occupancy {
      bins light = {[0 : OCC_BUSY - 1]};
      bins busy = {[OCC_BUSY : OCC_HEAVY - 1]};
      bins heavy = {[OCC_HEAVY : POOL_SHARED_SIZE - 1]};
      bins reserved = {[POOL_SHARED_SIZE : $]};
    }
    cp_hit: coverpoint commit_hit {bins miss = {0}; bins hit = {1};}
    cp_state: coverpoint commit_state {
      bins dir_i = {DIR_I}; bins dir_s = {DIR_S}; bins dir_e = {DIR_E};
    }
    cp_opcode: coverpoint commit_opcode {
      bins read_shared = {REQ_READ_SHARED};
      bins read_unique = {REQ_READ_UNIQUE};
      bins upgrade = {REQ_UPGRADE};
      bins victim_clean = {REQ_VICTIM_CLEAN};
      bins victim_dirty = {REQ_VICTIM_DIRTY};
      bins atomic = {REQ_ATOMIC};
      bins io_read = {REQ_IO_READ};
      bins io_write = {REQ_IO_WRITE};
      bins io_write_partial = {REQ_IO_WRITE_PARTIAL};
    }
    cp_row: coverpoint commit_row {
      bins rs_miss = {0};
      bins rs_shared = {1};
      bins rs_fwd = {2};
      bins ru_miss = {3};
      bins ru_shared = {4};
      bins ru_fwd = {5};
      bins read_own = {6};
      bins upg_ack = {7};
      bins upg_fail = {8};
      bins vic_owner = {9};
      bins vic_sharer = {10};
      bins vic_stale = {11};
      bins atomic = {12};
      bins io_read_mem = {13};
      bins io_read_fwd = {14};
      bins io_write = {15};
    }
    x_chain: cross cp_depth, cp_hit, cp_state, cp_opcode;
    x_load: cross cp_occupancy, cp_opcode;
    x_row_depth: cross cp_row, cp_depth;
  endgroup

  // Message: type by the directory state its transaction found and the chain behind it
  covergroup cg_msg with function sample (int msg_code, dir_state_e msg_state, int msg_depth);
    cp_msg: coverpoint msg_code {
      bins snp_fwd_shared = {MSG_SNP + int'(SNP_FWD_SHARED)};
      bins snp_fwd_unique = {MSG_SNP + int'(SNP_FWD_UNIQUE)};
      bins snp_fwd_once = {MSG_SNP + int'(SNP_FWD_ONCE)};
      bins snp_inv = {MSG_SNP + int'(SNP_INV)};
      bins snp_inv_wb = {MSG_SNP + int'(SNP_INV_WB)};
      bins rsp_upg_ack = {MSG_RSP_OUT + int'(RSP_UPG_ACK)};
      bins rsp_upg_fail = {MSG_RSP_OUT + int'(RSP_UPG_FAIL)};
      bins rsp_vic_ack = {MSG_RSP_OUT + int'(RSP_VIC_ACK)};
      bins rsp_comp = {MSG_RSP_OUT + int'(RSP_COMP)};
      bins rsp_data_pull = {MSG_RSP_OUT + int'(RSP_DATA_PULL)};
      bins rsp_err = {MSG_RSP_OUT + int'(RSP_ERR)};
      bins dat_comp_data = {MSG_DAT_OUT + int'(DAT_COMP_DATA)};
      bins in_comp_ack = {MSG_RSP_IN + int'(RSP_COMP_ACK)};
      bins in_snp_resp = {MSG_RSP_IN + int'(RSP_SNP_RESP)};
      bins in_snp_resp_data = {MSG_DAT_IN + int'(DAT_SNP_RESP_DATA)};
      bins in_wr_data = {MSG_DAT_IN + int'(DAT_WR_DATA)};
      bins retry_ack = {MSG_RETRY + int'(RTY_RETRY_ACK)};
      bins credit_grant = {MSG_RETRY + int'(RTY_CREDIT_GRANT)};
    }
    cp_state: coverpoint msg_state {
      bins dir_i = {DIR_I}; bins dir_s = {DIR_S}; bins dir_e = {DIR_E};
    }
    cp_depth: coverpoint msg_depth {
      bins head_alone = {0}; bins one_waiter = {1}; bins many_waiters = {[2 : $]};
    }
    x_msg: cross cp_msg, cp_state, cp_depth;
  endgroup

  cg_commit commit_cov = new;
  cg_msg msg_cov = new;

  // Commits by chain cross point, read by tests that aim at one
  int chain_count[string];

  function automatic void sample_commit(int depth, int occupancy, bit hit, dir_state_e state,
                                        req_opcode_e opcode, int row);
    string key;
    commit_cov.sample(depth, occupancy, hit, state, opcode, row);
    key = $sformatf("%s/%s/%0d/%0d", opcode.name(), state.name(), (depth >= 2) ? 2 : depth, hit);
    if (chain_count.exists(key)) chain_count[key]++;
    else chain_count[key] = 1;
  endfunction

  function automatic void sample_msg(int code, dir_state_e state, int depth);
    msg_cov.sample(code, state, depth);
  endfunction

endmodule

/* verilator lint_on VARHIDDEN */
/* verilator lint_on UNUSEDSIGNAL */
