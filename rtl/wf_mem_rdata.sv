// R channel: beats queue here and are written into their entry's slot at one per cycle
module wf_mem_rdata
  import wf_pkg::*;
  import wf_mem_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                   axi_home_rvalid,
    output logic                   home_axi_rready,
    input  logic [   AXI_ID_W-1:0] axi_home_rid,
    input  logic [ AXI_DATA_W-1:0] axi_home_rdata,
    input  logic [            1:0] axi_home_rresp,
    input  logic                   axi_home_rlast,
    input  logic [AXI_RUSER_W-1:0] axi_home_ruser,

    // Slot table
    output logic       r_fire,
    output rd_slot_t   r_slot,
    output logic       r_err,
    input  logic       r_beat,
    output rd_slot_t   head_slot,
    input  logic       head_live,
    input  trk_id_t    head_trk_id,
    input  logic       head_dropped,
    input  logic       head_err,
    input  line_addr_t head_line,
    input  logic       head_spec,
    input  logic       head_meta_only,
    input  logic       head_stale,
    output logic       head_done,

    // Buffer write
    output logic    rdata_wr_valid,
    output buf_wr_t rdata_wr,
    input  logic    rdata_wr_ready,

    output logic         mem_trk_rdata_valid,
    output mem_trk_evt_t mem_trk_rdata,
    output logic         mem_trk_rd_done_valid,
    output trk_id_t      mem_trk_rd_done_id,
    output logic         mem_dir_meta_valid,
    output mem_meta_t    mem_dir_meta,
    output logic         rd_err_valid,
    output line_addr_t   rd_err_line
);

  localparam int unsigned R_CNT_W = $clog2(R_Q_DEPTH + 1);

  logic                  rready_q;
  r_beat_t               in_beat;
  logic                  fifo_in_ready;
  logic                  head_valid;
  r_beat_t               head;
  logic                  head_pop;
  logic                  head_write;
  logic    [R_CNT_W-1:0] fifo_count;

  // Ready is registered and leaves room for the beat accepted in the cycle it is computed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= (fifo_count + R_CNT_W'(r_fire)) < R_CNT_W'(R_Q_DEPTH);
    end
  end

  assign home_axi_rready = rready_q;
  assign r_fire = axi_home_rvalid && rready_q;
  assign r_slot = axi_home_rid[READ_SLOT_W-1:0];
  assign r_err = (axi_home_rresp != AXI_RESP_OKAY);

  assign in_beat = '{
          slot: r_slot,
          beat: r_beat,
          last: axi_home_rlast,
          poison: r_err || axi_home_ruser[META_W],
          meta: axi_home_ruser[META_W-1:0],
          data: axi_home_rdata
      };

  wf_fifo #(
      .T    (r_beat_t),
      .DEPTH(R_Q_DEPTH)
  ) u_r_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r_fire),
      .in_data  (in_beat),
      .in_ready (fifo_in_ready),
      .out_valid(head_valid),
      .out_data (head),
      .out_ready(head_pop),
      .count    (fifo_count)
  );

  // Dropped reads, metadata-only reads and beats of no live read never reach the buffer
  assign head_slot = head.slot;
  assign head_write = head_valid && head_live && !head_dropped && !head_meta_only;
  assign head_pop = head_valid && (!head_write || rdata_wr_ready);
  assign head_done = head_pop && head.last && head_live;

  assign rdata_wr_valid = head_write;
  assign rdata_wr = '{
          slot: head_trk_id,
          beat: head.beat,
          be: '1,
          poison: head.poison,
          data: head.data
      };

  assign mem_trk_rdata_valid = head_done && head_write;
  assign mem_trk_rdata = '{trk_id: head_trk_id, err: head_err};
  assign mem_trk_rd_done_valid = head_done && !head_meta_only;
  assign mem_trk_rd_done_id = head_trk_id;
  assign rd_err_valid = head_done && head_err;
  assign rd_err_line = head_line;

  // Metadata from the last beat of every speculative or metadata-only read that is still wanted
  assign mem_dir_meta_valid = head_done && (head_spec || head_meta_only) && !head_dropped;
  assign mem_dir_meta = '{
          trk_id: head_trk_id,
          err: head_err,
          stale: head_stale,
          meta_only: head_meta_only,
          meta: head.meta
      };

  // The ID bits above the read slots are never issued
  logic unused_r;
  assign unused_r = fifo_in_ready ^ (^(axi_home_rid >> READ_SLOT_W));

endmodule
