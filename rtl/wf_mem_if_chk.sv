// Memory interface assertions: AXI handshakes, outstanding limits, per-line ordering, drops,
// queue overflow, MD write retries
module wf_mem_if_chk
  import wf_pkg::*;
  import wf_mem_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic md,

    input logic         trk_mem_rd_valid,
    input mem_rd_req_t  trk_mem_rd,
    input logic         mem_trk_rd_ready,
    input logic         trk_mem_drop_valid,
    input trk_id_t      trk_mem_drop_id,
    input logic         trk_mem_wr_valid,
    input mem_wr_req_t  trk_mem_wr,
    input logic         mem_trk_wr_ready,
    input logic         mem_trk_rdata_valid,
    input mem_trk_evt_t mem_trk_rdata,
    input logic         mem_trk_wr_held_valid,
    input trk_id_t      mem_trk_wr_held_id,
    input logic         evc_mem_hold_valid,
    input line_addr_t   evc_mem_hold_line,
    input logic         mem_buf_wr_valid,
    input logic         mem_buf_rd_valid,

    input logic                   home_axi_arvalid,
    input logic                   axi_home_arready,
    input logic [   AXI_ID_W-1:0] home_axi_arid,
    input logic [ AXI_ADDR_W-1:0] home_axi_araddr,
    input logic [            7:0] home_axi_arlen,
    input logic [            2:0] home_axi_arsize,
    input logic [            1:0] home_axi_arburst,
    input logic                   axi_home_rvalid,
    input logic                   home_axi_rready,
    input logic [   AXI_ID_W-1:0] axi_home_rid,
    input logic                   axi_home_rlast,
    input logic                   home_axi_awvalid,
    input logic                   axi_home_awready,
    input logic [   AXI_ID_W-1:0] home_axi_awid,
    input logic [ AXI_ADDR_W-1:0] home_axi_awaddr,
    input logic [            7:0] home_axi_awlen,
    input logic [            2:0] home_axi_awsize,
    input logic [            1:0] home_axi_awburst,
    input logic [AXI_AWUSER_W-1:0] home_axi_awuser,
    input logic                   home_axi_wvalid,
    input logic                   axi_home_wready,
    input logic [ AXI_DATA_W-1:0] home_axi_wdata,
    input logic [ AXI_STRB_W-1:0] home_axi_wstrb,
    input logic                   home_axi_wlast,
    input logic [AXI_WUSER_W-1:0] home_axi_wuser,
    input logic                   axi_home_bvalid,
    input logic                   home_axi_bready,
    input logic [   AXI_ID_W-1:0] axi_home_bid,
    input logic [            1:0] axi_home_bresp,

    // Internal state
    input logic         run,
    input rd_slot_vec_t rd_is_free,
    input logic         rd_fire,
    input rd_slot_t     rd_alloc_slot,
    input rd_slot_t     head_slot,
    input logic         rdata_wr_fire,
    input pwt_state_e   pwt_state        [PWT_ENTRIES],
    input line_addr_t   pwt_line         [PWT_ENTRIES],
    input pwt_vec_t     pwt_is_free,
    input pwt_vec_t     pwt_alloc_free,
    input logic         pwt_wr_alloc,
    input pwt_vec_t     pwt_wr_queued_vec,
    input logic         r_fifo_push,
    input logic         r_fifo_ready,
    input logic         order_push,
    input logic         order_ready,
    input logic         w_fifo_push,
    input logic         w_fifo_ready,
    input logic         merge_push,
    input logic         merge_room,
    input pwt_vec_t     pwt_md_entry,
    input pwt_vec_t     pwt_wb_valid,
    input pwt_vec_t     pwt_queued_data,
    input pwt_vec_t     pwt_has_wq,
    input logic         pwt_wq_take,
    input wq_vec_t      pwt_wq_busy,
    input err_evt_t     mem_wq_ras_err,
    input err_evt_t     mem_commit_ras_err,
    input err_evt_t     mem_pwt_ras_err
);

  localparam int unsigned AXI_IDS = 1 << AXI_ID_W;

  logic                          ar_fire;
  logic                          r_fire;
  logic                          aw_fire;
  logic                          w_fire;
  logic                          b_fire;
  logic                          ar_new;
  logic                          ar_stalled_q;
  line_addr_t                    ar_line;
  line_addr_t                    aw_line;

  int unsigned                   reads_out_q;
  logic            [AXI_IDS-1:0] ar_busy_q;
  logic            [AXI_IDS-1:0] r_second_q;
  logic            [AXI_IDS-1:0] r_single_q;
  logic            [AXI_IDS-1:0] aw_busy_q;
  line_addr_t                    aw_line_q            [    AXI_IDS];
  logic                          w_second_q;
  logic            [AXI_IDS-1:0] aw_single_q;
  logic            [AXI_IDS-1:0] aw_resend_q;
  logic            [AXI_IDS-1:0] retry_owed_q;
  logic            [AXI_IDS-1:0] freed_since_q;
  logic [AXI_AWUSER_W-1:0]       aw_user_q            [    AXI_IDS];
  logic                          b_err;
  logic                          b_sole_record;

  longint unsigned               cycle_q;
  longint unsigned               pwt_birth_q          [PWT_ENTRIES];
  pwt_vec_t                      pwt_live_q;
  longint unsigned               rd_stamp_q           [ READ_SLOTS];
  trk_id_t                       slot_trk_q           [ READ_SLOTS];
  rd_slot_vec_t                  slot_dropped_q;

  logic                          aw_line_busy;
  logic                          raw_violation;
  logic                          line_order_violation;
  logic                          hold_again;
  int unsigned                   free_entries;
  int unsigned                   write_entries;
  int unsigned                   hold_entries;

  assign ar_fire = home_axi_arvalid && axi_home_arready;
  assign r_fire  = axi_home_rvalid && home_axi_rready;
  assign aw_fire = home_axi_awvalid && axi_home_awready;
  assign w_fire  = home_axi_wvalid && axi_home_wready;
  assign b_fire  = axi_home_bvalid && home_axi_bready;
  assign ar_line = home_axi_araddr[AXI_ADDR_W-1:LINE_OFS_W];
  assign aw_line = home_axi_awaddr[AXI_ADDR_W-1:LINE_OFS_W];

  // Reset
  // The reset check samples rst_n on the clock on purpose
  // verilator lint_off SYNCASYNCNET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !home_axi_arvalid && !home_axi_awvalid && !home_axi_wvalid && !home_axi_rready &&
      !home_axi_bready && !mem_trk_rd_ready && !mem_trk_wr_ready && !mem_buf_wr_valid &&
      !mem_buf_rd_valid);
  // verilator lint_on SYNCASYNCNET

  // Handshake stability
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      home_axi_arvalid && !axi_home_arready |=> home_axi_arvalid &&
      $stable(
      {home_axi_arid, home_axi_araddr, home_axi_arlen, home_axi_arsize, home_axi_arburst}
  ));

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      home_axi_awvalid && !axi_home_awready |=> home_axi_awvalid &&
      $stable(
      {home_axi_awid, home_axi_awaddr, home_axi_awlen, home_axi_awsize, home_axi_awburst,
       home_axi_awuser}
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      home_axi_wvalid && !axi_home_wready |=> home_axi_wvalid &&
      $stable(
      {home_axi_wdata, home_axi_wstrb, home_axi_wlast, home_axi_wuser}
  ));

  // Lines are two beats, MD metadata-only accesses one
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) home_axi_arvalid |->
      (home_axi_arlen == 8'(BEATS - 1) || home_axi_arlen == 8'd0) && home_axi_arburst == 2'b01 &&
      home_axi_araddr[LINE_OFS_W-1:0] == '0);

  // Outstanding reads, IDs and beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_out_q <= 0;
      ar_busy_q   <= '0;
      r_second_q  <= '0;
      r_single_q  <= '0;
      aw_busy_q   <= '0;
      w_second_q  <= 1'b0;
    end else begin
      reads_out_q <= reads_out_q + 32'(ar_fire) - 32'(r_fire && axi_home_rlast);
      if (ar_fire) begin
        ar_busy_q[home_axi_arid]  <= 1'b1;
        r_single_q[home_axi_arid] <= (home_axi_arlen == 8'd0);
      end
      if (r_fire && !r_single_q[axi_home_rid]) begin
        r_second_q[axi_home_rid] <= !r_second_q[axi_home_rid];
      end
      if (r_fire) begin
        if (axi_home_rlast) begin
          ar_busy_q[axi_home_rid] <= 1'b0;
        end
      end
      if (aw_fire) begin
        aw_busy_q[home_axi_awid]   <= 1'b1;
        aw_line_q[home_axi_awid]   <= aw_line;
      end
      if (b_fire) begin
        aw_busy_q[axi_home_bid] <= 1'b0;
      end
      if (w_fire && !(home_axi_wlast && !w_second_q)) begin
        w_second_q <= !w_second_q;
      end
    end
  end

  a_reads_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) reads_out_q <= READ_SLOTS);

  a_arid_unique :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !ar_busy_q[home_axi_arid]);

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> ar_busy_q[axi_home_rid]);

  a_rlast_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire |-> axi_home_rlast == (r_second_q[axi_home_rid] || r_single_q[axi_home_rid]));

  // A single W beat is a metadata-only write, with no strobe
  a_wlast_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_fire && home_axi_wlast && !w_second_q |-> home_axi_wstrb == '0);

  // One write per line on AXI, unique write IDs
  always_comb begin
    aw_line_busy = 1'b0;
    for (int i = 0; i < AXI_IDS; i++) begin
      if (aw_busy_q[i] && (aw_line_q[i] == aw_line)) begin
        aw_line_busy = 1'b1;
      end
    end
  end

  a_awid_unique :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !aw_busy_q[home_axi_awid]);

  a_one_write_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !aw_line_busy);

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> aw_busy_q[axi_home_bid]);

  // MD retries. A write that memory's metadata depends on alone is a metadata-only write, one
  // carrying a writeback, or a data write whose AWUSER state is I. After an error response it
  // is sent again exactly once, as one beat with its address and AWUSER, and its entry stays
  // until then. No other write goes to AW twice without its entry being freed in between.
  assign b_err = (axi_home_bresp == AXI_RESP_SLVERR) || (axi_home_bresp == AXI_RESP_DECERR);
  assign b_sole_record = aw_single_q[axi_home_bid] || pwt_wb_valid[PWT_IDX_W'(axi_home_bid)]
      || (dir_state_e'(aw_user_q[axi_home_bid][META_DATA_W-1-:$bits(dir_state_e)]) == DIR_I);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_single_q   <= '0;
      aw_resend_q   <= '0;
      retry_owed_q  <= '0;
      freed_since_q <= '1;
    end else begin
      for (int e = 0; e < PWT_ENTRIES; e++) begin
        if (pwt_state[e] == PWT_FREE) begin
          freed_since_q[e] <= 1'b1;
        end
      end
      if (aw_fire) begin
        aw_single_q[home_axi_awid]   <= (home_axi_awlen == 8'd0);
        aw_resend_q[home_axi_awid]   <= retry_owed_q[home_axi_awid];
        retry_owed_q[home_axi_awid]  <= 1'b0;
        freed_since_q[home_axi_awid] <= 1'b0;
        aw_user_q[home_axi_awid]     <= home_axi_awuser;
      end
      if (b_fire) begin
        retry_owed_q[axi_home_bid] <= md && b_err && !aw_resend_q[axi_home_bid] && b_sole_record;
      end
    end
  end

  a_retry_shape :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire && retry_owed_q[home_axi_awid] |->
      home_axi_awlen == 8'd0 && aw_line == aw_line_q[home_axi_awid] &&
      home_axi_awuser == aw_user_q[home_axi_awid]);

  a_resend_owed :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire && !freed_since_q[home_axi_awid]
      |-> retry_owed_q[home_axi_awid]);

  generate
    for (genvar e = 0; e < PWT_ENTRIES; e++) begin : g_retry_kept
      a_retry_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          retry_owed_q[e] |-> pwt_state[e] != PWT_FREE);
    end
  endgenerate

  // Birth of every pending-write entry and acceptance of every read, in cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q        <= 0;
      pwt_live_q     <= '0;
      slot_dropped_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1;
      for (int e = 0; e < PWT_ENTRIES; e++) begin
        pwt_live_q[e] <= !pwt_is_free[e];
        if (!pwt_is_free[e] && !pwt_live_q[e]) begin
          pwt_birth_q[e] <= cycle_q - 1;
        end
      end
      for (int s = 0; s < READ_SLOTS; s++) begin
        if (!rd_is_free[s] && trk_mem_drop_valid && (slot_trk_q[s] == trk_mem_drop_id)) begin
          slot_dropped_q[s] <= 1'b1;
        end
      end
      if (rd_fire) begin
        rd_stamp_q[rd_alloc_slot]     <= cycle_q;
        slot_trk_q[rd_alloc_slot]     <= trk_mem_rd.trk_id;
        slot_dropped_q[rd_alloc_slot] <= 1'b0;
      end
    end
  end

  // A new AR never has a write or placeholder of its line that is older than the read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_stalled_q <= 1'b0;
    end else begin
      ar_stalled_q <= home_axi_arvalid && !axi_home_arready;
    end
  end

  assign ar_new = home_axi_arvalid && !ar_stalled_q;

  always_comb begin
    raw_violation = 1'b0;
    for (int e = 0; e < PWT_ENTRIES; e++) begin
      if (ar_new && !pwt_is_free[e] && pwt_live_q[e] && (pwt_line[e] == ar_line) &&
          (pwt_birth_q[e] <= rd_stamp_q[home_axi_arid[READ_SLOT_W-1:0]])) begin
        raw_violation = 1'b1;
      end
    end
  end

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) !raw_violation);

  // At most one queued and one issued write per line
  always_comb begin
    line_order_violation = 1'b0;
    hold_again = 1'b0;
    free_entries = 0;
    write_entries = 0;
    hold_entries = 0;
    for (int e = 0; e < PWT_ENTRIES; e++) begin
      free_entries += 32'(pwt_alloc_free[e]);
      hold_entries += 32'(pwt_state[e] == PWT_HOLD);
      if (evc_mem_hold_valid && (pwt_state[e] == PWT_HOLD) &&
          (pwt_line[e] == evc_mem_hold_line)) begin
        hold_again = 1'b1;
      end
      write_entries += 32'(((pwt_state[e] == PWT_QUEUED) || (pwt_state[e] == PWT_ISSUED)) &&
          !pwt_md_entry[e]);
      for (int f = e + 1; f < PWT_ENTRIES; f++) begin
        if ((pwt_state[e] == pwt_state[f]) && (pwt_line[e] == pwt_line[f]) &&
            ((pwt_state[e] == PWT_QUEUED) || (pwt_state[e] == PWT_ISSUED))) begin
          line_order_violation = 1'b1;
        end
      end
    end
  end

  a_line_order :
  assert property (@(posedge clk) disable iff (!rst_n) !line_order_violation);

  a_write_entries :
  assert property (@(posedge clk) disable iff (!rst_n) write_entries <= MEM_WR_PENDING);

  // A queued write with data keeps its write-queue entry until AW
  a_wq_held :
  assert property (@(posedge clk) disable iff (!rst_n) (pwt_queued_data & ~pwt_has_wq) == '0);

  a_wq_room :
  assert property (@(posedge clk) disable iff (!rst_n) pwt_wq_take |-> pwt_wq_busy != '1);

  // One eviction per line, so one placeholder per line
  a_one_hold_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !hold_again);

  a_hold_count :
  assert property (@(posedge clk) disable iff (!rst_n) hold_entries <= EVICT_SLOTS);

  a_hold_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      evc_mem_hold_valid |-> free_entries >= 1 + 32'(pwt_wr_alloc));

  a_combine_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pwt_wr_queued_vec));

  // Dropped reads never write the buffer and never report data
  a_drop_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) rdata_wr_fire |->
      !slot_dropped_q[head_slot] &&
      !(trk_mem_drop_valid && (trk_mem_drop_id == slot_trk_q[head_slot])));

  a_drop_no_rdata :
  assert property (@(posedge clk) disable iff (!rst_n) mem_trk_rdata_valid |->
      !slot_dropped_q[head_slot] && (slot_trk_q[head_slot] == mem_trk_rdata.trk_id));

  // Ready to the tracker
  a_rd_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && !mem_trk_rd_ready |-> rd_is_free == '0);

  a_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_mem_wr_valid && mem_trk_wr_ready |=>
      mem_trk_wr_held_valid && (mem_trk_wr_held_id == $past(
      trk_mem_wr.trk_id
  )));

  // Queues
  a_r_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) r_fifo_push |-> r_fifo_ready);

  a_order_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> order_ready);

  a_w_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) w_fifo_push |-> w_fifo_ready);

  a_merge_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) merge_push |-> merge_room);

  // Check-bit logs: a byte-enable log names beat 0 of its slot, and a committed state is either
  // corrected or uncorrectable
  a_wq_err_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mem_wq_ras_err.hit & ~(NUM_ERR_CLS'(1) << ERR_BUF_PAR)) == '0);

  a_wq_err_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_wq_ras_err.hit[ERR_BUF_PAR] |-> !mem_wq_ras_err.line_addr[0]);

  a_commit_err_class :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      mem_commit_ras_err.hit
  ) && ((mem_commit_ras_err.hit & ~((NUM_ERR_CLS'(1) << ERR_DIR_CE) |
                                    (NUM_ERR_CLS'(1) << ERR_META))) == '0));

  a_pwt_err_class :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      mem_pwt_ras_err.hit
  ) && ((mem_pwt_ras_err.hit & ~((NUM_ERR_CLS'(1) << ERR_DIR_CE) |
                                 (NUM_ERR_CLS'(1) << ERR_META))) == '0));

  logic unused_chk;
  assign unused_chk = trk_mem_rd_valid ^ trk_mem_rd.spec ^ trk_mem_rd.meta_only ^
      (^trk_mem_rd.line_addr) ^ (^trk_mem_wr) ^ (^home_axi_arsize) ^ (^home_axi_awlen) ^
      (^home_axi_awsize) ^ (^home_axi_awburst) ^ mem_trk_rdata.err ^ (^mem_wq_ras_err) ^
      (^mem_commit_ras_err) ^ (^mem_pwt_ras_err);

endmodule

bind wf_mem_if wf_mem_if_chk u_wf_mem_if_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .trk_mem_rd_valid     (rd_valid),
    .trk_mem_rd           (rd_req),
    .mem_trk_rd_ready     (rd_ready),
    .trk_mem_drop_valid   (trk_mem_drop_valid),
    .trk_mem_drop_id      (trk_mem_drop_id),
    .trk_mem_wr_valid     (trk_mem_wr_valid),
    .trk_mem_wr           (trk_mem_wr),
    .mem_trk_wr_ready     (mem_trk_wr_ready),
    .mem_trk_rdata_valid  (mem_trk_rdata_valid),
    .mem_trk_rdata        (mem_trk_rdata),
    .mem_trk_wr_held_valid(mem_trk_wr_held_valid),
    .mem_trk_wr_held_id   (mem_trk_wr_held_id),
    .evc_mem_hold_valid   (evc_mem_hold_valid),
    .evc_mem_hold_line    (evc_mem_hold_line),
    .mem_buf_wr_valid     (mem_buf_wr_valid),
    .mem_buf_rd_valid     (mem_buf_rd_valid),
    .home_axi_arvalid     (home_axi_arvalid),
    .axi_home_arready     (axi_home_arready),
    .home_axi_arid        (home_axi_arid),
    .home_axi_araddr      (home_axi_araddr),
    .home_axi_arlen       (home_axi_arlen),
    .home_axi_arsize      (home_axi_arsize),
    .home_axi_arburst     (home_axi_arburst),
    .axi_home_rvalid      (axi_home_rvalid),
    .home_axi_rready      (home_axi_rready),
    .axi_home_rid         (axi_home_rid),
    .axi_home_rlast       (axi_home_rlast),
    .home_axi_awvalid     (home_axi_awvalid),
    .axi_home_awready     (axi_home_awready),
    .home_axi_awid        (home_axi_awid),
    .home_axi_awaddr      (home_axi_awaddr),
    .home_axi_awlen       (home_axi_awlen),
    .home_axi_awsize      (home_axi_awsize),
    .home_axi_awburst     (home_axi_awburst),
    .home_axi_awuser      (home_axi_awuser),
    .home_axi_wvalid      (home_axi_wvalid),
    .axi_home_wready      (axi_home_wready),
    .home_axi_wdata       (home_axi_wdata),
    .home_axi_wstrb       (home_axi_wstrb),
    .home_axi_wlast       (home_axi_wlast),
    .home_axi_wuser       (home_axi_wuser),
    .axi_home_bvalid      (axi_home_bvalid),
    .home_axi_bready      (home_axi_bready),
    .axi_home_bid         (axi_home_bid),
    .axi_home_bresp       (axi_home_bresp),
    .md                   (VARIANT == VAR_MD),
    .run                  (run_q),
    .rd_is_free           (u_rd.is_free),
    .rd_fire              (u_rd.rd_fire),
    .rd_alloc_slot        (u_rd.alloc_slot),
    .head_slot            (head_slot),
    .rdata_wr_fire        (rdata_wr_valid && rdata_wr_ready),
    .pwt_state            (u_pwt.state_q),
    .pwt_line             (u_pwt.line_q),
    .pwt_is_free          (u_pwt.is_free),
    .pwt_alloc_free       (u_pwt.alloc_free),
    .pwt_wr_alloc         (u_pwt.wr_alloc),
    .pwt_wr_queued_vec    (u_pwt.wr_queued_vec),
    .r_fifo_push          (r_fire),
    .r_fifo_ready         (u_rdata.fifo_in_ready),
    .order_push           (wseq_push),
    .order_ready          (u_wseq.order_in_ready),
    .w_fifo_push          (u_wseq.inflight_q || u_wseq.meta_push),
    .w_fifo_ready         (u_wseq.w_in_ready),
    .merge_push           (merge_push),
    .merge_room           (merge_room),
    .pwt_md_entry         (u_pwt.md_entry_q),
    .pwt_wb_valid         (u_pwt.wb_valid_q),
    .pwt_queued_data      (u_pwt.is_queued & ~u_pwt.meta_only_q),
    .pwt_has_wq           (u_pwt.has_wq_q),
    .pwt_wq_take          (u_pwt.wq_take),
    .pwt_wq_busy          (u_pwt.wq_busy_q),
    .mem_wq_ras_err       (mem_wq_ras_err),
    .mem_commit_ras_err   (mem_commit_ras_err),
    .mem_pwt_ras_err      (mem_pwt_ras_err)
);
