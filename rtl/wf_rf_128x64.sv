// 128x64 1R1W register file with per-bit write mask (fakeregfile_128x64). A configuration
// with fewer rows keeps the macro and uses its low rows.
module wf_rf_128x64 #(
    parameter  int unsigned ROWS   = 128,
    localparam int unsigned ADDR_W = $clog2(ROWS)
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [      63:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [      63:0] wr_data,
    input  logic [      63:0] wr_mask
);

`ifdef SYNTHESIS

  fakeregfile_128x64 u_macro (
      .rclk     (clk),
      .ren_in   (rd_en),
      .raddr_in (7'(rd_addr)),
      .rdata_out(rd_data),
      .wclk     (clk),
      .wen_in   (wr_en),
      .waddr_in (7'(wr_addr)),
      .wdata_in (wr_data),
      .wmask_in (wr_mask)
  );

`else

  logic [63:0] mem_q[ROWS];

  // Contents start unknown, as in silicon; +wf_rf_init zeroes them for debug
  initial begin
    if ($test$plusargs("wf_rf_init")) begin
      for (int row = 0; row < ROWS; row++) begin
        mem_q[row] = '0;
      end
    end
  end

  // A read of the row being written returns the old contents, and without a read the output
  // holds. Plain always because the optional zeroing above also writes the array.
  always @(posedge clk) begin
    if (wr_en) begin
      mem_q[wr_addr] <= (mem_q[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
    end
    if (rd_en) begin
      rd_data <= mem_q[rd_addr];
    end
  end

`endif

endmodule
