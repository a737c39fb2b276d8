// Snoop engine tests of eviction INV_WB, included into the fabric testbench module

// One eviction offered at the falling edge, optionally beside a result
task automatic drive_evc(evict_req_t evc, bit with_res, dir_result_t res);
  @(negedge clk);
  evc_snp_valid = 1'b1;
  evc_snp = evc;
  dir_res_valid = with_res;
  dir_res = res;
  @(negedge clk);
  evc_snp_valid = 1'b0;
  dir_res_valid = 1'b0;
endtask

function automatic evict_req_t mk_evc(trk_id_t trk_id, agent_vec_t vec);
  evict_req_t evc;
  evc.trk_id = trk_id;
  evc.line_addr = line_addr_t'(32'h0bad_0000 + 32'(trk_id));
  evc.state = $onehot(vec) ? DIR_E : DIR_S;
  evc.vec = vec;
  return evc;
endfunction

// Targets of every INV_WB in the log for one home transaction
function automatic agent_vec_t invwb_targets(trk_id_t entry, output int count);
  agent_vec_t seen;
  seen  = '0;
  count = 0;
  foreach (out_snp_log[i]) begin
    if (out_snp_log[i].msg.home_txn == entry && out_snp_log[i].msg.opcode == SNP_INV_WB) begin
      seen[out_snp_log[i].msg.tgt[3:0]] = 1'b1;
      count++;
    end
  end
  return seen;
endfunction

//------------------------------------------------------------------------------------------------
// An eviction's INV_WB carry its entry and the home as requester, and its answers are collected
// by target and reported to the eviction engine, never to the tracker
task automatic test_snoop_evict_answers();
  evict_req_t  evc;
  agent_vec_t  seen;
  int          count;

  begin_test("snoop_evict_answers");
  set_out_defaults();
  reset_dut(1'b1, 1'b1);
  evc_done_log.delete();
  wait_cycles(15);

  evc = mk_evc(40, 16'h008a);  // agents 1, 3 and 7
  drive_evc(evc, 1'b0, '0);
  wait_cycles(10);
  seen = invwb_targets(40, count);
  check(seen == 16'h008a && count == 3 && out_snp_log.size() == 3, "INV_WB to every holder");
  foreach (out_snp_log[i]) begin
    check(out_snp_log[i].msg.line_addr == evc.line_addr && out_snp_log[i].msg.req_agent == HOME_ID
          && out_snp_log[i].msg.state == GS_I && out_snp_log[i].msg.ack_cnt == 0,
          "INV_WB fields of an eviction");
  end

  rsp_tx_q.push_back(mk_snp_resp(5'd1, 40));
  rsp_tx_q.push_back(mk_snp_resp(5'd1, 40));
  wait_cycles(8);
  check(count_err(snp_err_log, ERR_PROTO) == 1, "duplicate answer logged");
  check(evc_done_log.size() == 0, "duplicate did not stand in for a missing answer");

  dat_tx_q.push_back(mk_snp_data(5'd3, 40, 1'b1));
  dat_tx_q.push_back(mk_snp_data(5'd3, 40, 1'b0));
  wait_cycles(8);
  check(buf_wr_log.size() == 2 && buf_wr_log[0].wr.slot == 40 && buf_wr_log[1].wr.slot == 40,
        "dirty line written to the eviction's slot");
  check(evc_done_log.size() == 0, "done while agent 7 still owes an answer");

  rsp_tx_q.push_back(mk_snp_resp(5'd7, 40));
  wait_cycles(8);
  check(evc_done_log.size() == 1 && evc_done_log[0].done.trk_id == 40 && evc_done_log[0].done.dirty,
        "eviction done with dirty data");
  check(done_log.size() == 0, "eviction answers reported to the tracker");

  // A clean eviction
  evc = mk_evc(41, 16'h4000);
  drive_evc(evc, 1'b0, '0);
  wait_cycles(6);
  rsp_tx_q.push_back(mk_snp_resp(5'd14, 41));
  wait_cycles(8);
  check(evc_done_log.size() == 2 && evc_done_log[1].done.trk_id == 41 && !evc_done_log[1].done.dirty,
        "clean eviction done");
  check(done_log.size() == 0 && count_err(snp_err_log, ERR_PROTO) == 1, "no stray done or error");
  end_test();
endtask

//------------------------------------------------------------------------------------------------
// Evictions beside results: forwards still leave the cycle after their result, every target of
// both sources gets exactly one snoop, and dones go to their own side
task automatic test_snoop_evict_beside_results();
  dir_result_t r;
  evict_req_t  evc;
  agent_vec_t  seen;
  int          count;
  int          fwd_index;
  int          res_cyc;

  begin_test("snoop_evict_beside_results");
  set_out_defaults();
  reset_dut(1'b1, 1'b1);
  evc_done_log.delete();
  wait_cycles(15);

  // Invalidations of a result and an eviction in the same cycle
  r = mk_res(20, 5'd0);
  r.inv_vec = 16'hff00;
  r.ack_cnt = 8;
  evc = mk_evc(50, 16'h00fe);
  drive_evc(evc, 1'b1, r);

  // A forward while both expansions are running
  wait_cycles(2);
  r = mk_res(21, 5'd2);
  r.fwd = 1'b1;
  r.fwd_opcode = SNP_FWD_UNIQUE;
  r.fwd_tgt = 5'd12;
  res_cyc = cyc;
  drive_res(r);

  // A second eviction queued behind the first
  evc = mk_evc(51, 16'h0001);
  drive_evc(evc, 1'b0, '0);
  wait_cycles(40);

  fwd_index = -1;
  foreach (out_snp_log[i]) begin
    if (out_snp_log[i].msg.opcode == SNP_FWD_UNIQUE) fwd_index = i;
  end
  check(fwd_index >= 0 && out_snp_log[fwd_index].cyc <= res_cyc + 3,
        "forward not held behind eviction INV_WB");
  seen = invwb_targets(50, count);
  check(seen == 16'h00fe && count == 7, "first eviction's INV_WB");
  seen = invwb_targets(51, count);
  check(seen == 16'h0001 && count == 1, "second eviction's INV_WB");
  count = 0;
  seen = '0;
  foreach (out_snp_log[i]) begin
    if (out_snp_log[i].msg.opcode == SNP_INV) begin
      check(out_snp_log[i].msg.home_txn == 20 && out_snp_log[i].msg.req_agent == 5'd0,
            "INV of the result");
      seen[out_snp_log[i].msg.tgt[3:0]] = 1'b1;
      count++;
    end
  end
  check(seen == 16'hff00 && count == 8, "result's INV");
  check(out_snp_log.size() == 1 + 7 + 1 + 8, "no snoop sent twice");

  // Answers to both evictions and the forward
  for (int agent = 1; agent < 8; agent++) rsp_tx_q.push_back(mk_snp_resp(agent_id_t'(agent), 50));
  rsp_tx_q.push_back(mk_snp_resp(5'd12, 21));
  rsp_tx_q.push_back(mk_snp_resp(5'd0, 51));
  wait_cycles(30);
  check(evc_done_log.size() == 2 && done_log.size() == 1 && done_log[0].done.trk_id == 21,
        "dones split between the eviction engine and the tracker");
  check(snp_err_log.size() == 0, "no protocol error");
  end_test();
endtask
