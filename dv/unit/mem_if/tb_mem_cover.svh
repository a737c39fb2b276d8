// Cover points: internal events each test run must have reached at least once

localparam int NUM_COVER = 26;
string cover_name[NUM_COVER];
int    cover_hits[NUM_COVER];
logic  cover_now [NUM_COVER];

always_comb begin
  cover_now[0] = u_mem_if.u_rd.rd_fire && u_mem_if.u_rd.pwt_rd_hit;
  cover_now[1]  = u_mem_if.u_rd.rd_fire && !u_mem_if.u_rd.pwt_rd_hit &&
      u_mem_if.u_rd.pwt_rd_same_cycle;
  cover_now[2] = u_mem_if.u_rd.fresh_bypass;
  cover_now[3] = u_mem_if.u_rd.rd_fire && u_mem_if.u_rd.fresh_go && !u_mem_if.u_rd.fresh_bypass;
  cover_now[4] = u_mem_if.u_rd.lookup_valid_q && u_mem_if.u_rd.pwt_recheck_hit;
  cover_now[5] = u_mem_if.u_rd.lookup_valid_q && !u_mem_if.u_rd.pwt_recheck_hit;
  cover_now[6] = u_mem_if.u_pwt.wr_combine;
  cover_now[7] = u_mem_if.u_pwt.wr_convert;
  cover_now[8] = u_mem_if.u_pwt.consume_vec != '0;
  cover_now[9] = u_mem_if.u_pwt.cancel_vec != '0;
  cover_now[10] = u_mem_if.u_pwt.wr_alloc && (u_mem_if.u_pwt.wr_pred_vec != '0);
  cover_now[11] = (u_mem_if.u_pwt.st_block & u_mem_if.u_pwt.is_queued
      & ~u_mem_if.u_pwt.pred_pending_q) != '0;
  cover_now[12] = 1'b0;
  cover_now[13] = 1'b0;
  cover_now[14] = 1'b0;
  cover_now[15] = 1'b0;
  cover_now[16] = 1'b0;
  for (int s = 0; s < READ_SLOTS; s++) begin
    if (u_mem_if.u_rd.drop_match[s]) begin
      unique case (u_mem_if.u_rd.state_q[s])
        wf_mem_pkg::RS_WAIT, wf_mem_pkg::RS_RECHECK, wf_mem_pkg::RS_LOOKUP: cover_now[12] = 1'b1;
        wf_mem_pkg::RS_ARQ, wf_mem_pkg::RS_AR: cover_now[13] = 1'b1;
        wf_mem_pkg::RS_DATA: begin
          if (u_mem_if.u_rd.beat_q[s]) cover_now[15] = 1'b1;
          else cover_now[14] = 1'b1;
        end
        default: ;
      endcase
    end
  end
  for (int s = 0; s < READ_SLOTS; s++) begin
    if (u_mem_if.r_fire && !u_mem_if.r_beat && u_mem_if.u_rd.beat_q[s] &&
        u_mem_if.u_rd.state_q[s] == wf_mem_pkg::RS_DATA) begin
      cover_now[16] = 1'b1;
    end
  end
  cover_now[17] = u_mem_if.rdata_wr_valid && u_mem_if.merge_wr_valid;
  cover_now[18] = u_mem_if.wseq_rd_valid && u_mem_if.merge_rd_valid;
  cover_now[19] = u_buf.stage_valid_q && u_buf.ing_buf_wr_valid && (u_buf.stage_bank == u_buf.ing_wr_bank);
  cover_now[20] = u_buf.rd_conflict;
  cover_now[21] = rvalid && rready && rresp != AXI_RESP_OKAY;
  cover_now[22] = bvalid && bready && bresp != AXI_RESP_OKAY;
  cover_now[23] = u_mem_if.run_q && !mem_trk_rd_ready && trk_mem_rd_valid;
  cover_now[24] = u_mem_if.run_q && !mem_trk_wr_ready && trk_mem_wr_valid;
  cover_now[25] = wvalid && awvalid && !awready;
end

initial begin
  cover_name = '{
      "read waits on a pending write",
      "read meets a write of its line in the same cycle",
      "read goes straight to AR",
      "read queues for AR",
      "recheck finds another pending write",
      "recheck clears the read",
      "write combines",
      "write takes over a placeholder",
      "placeholder consumed by a combining write",
      "placeholder cancelled",
      "write waits for an older write's B",
      "write holds its line's queued write back from AW",
      "drop of a read waiting on a write",
      "drop of a read queued or on AR",
      "drop of a read before its first beat",
      "drop of a read between its beats",
      "R beats of two reads interleaved",
      "R data and a merge meet at the buffer write port",
      "W data and a merge meet at the buffer read port",
      "buffer write bank conflict",
      "buffer read bank conflict",
      "read error response",
      "write error response",
      "read refused for want of a slot",
      "write refused with the queue full",
      "W data ahead of AW"
  };
  for (int i = 0; i < NUM_COVER; i++) cover_hits[i] = 0;
end

always @(posedge clk) begin
  if (rst_n) begin
    for (int i = 0; i < NUM_COVER; i++) cover_hits[i] += int'(cover_now[i]);
  end
end

task automatic check_cover();
  for (int i = 0; i < NUM_COVER; i++) begin
    $display("  cover %6d  %s", cover_hits[i], cover_name[i]);
    check(cover_hits[i] > 0, $sformatf("cover: %s", cover_name[i]));
  end
endtask
