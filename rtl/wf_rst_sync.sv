// Reset synchronizer: asynchronous assert, synchronous release after two clocks
module wf_rst_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  logic [1:0] sync_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

`ifdef SYNTHESIS

  assign rst_sync_n = sync_q[1];

`else

  // Silicon clears every flop on the level of rst_sync_n, and a four-state simulator sees its
  // first drop from X to 0 as a falling edge. A two-state simulator with random initial values
  // may start the net at 0, so no flop behind it would reset before its first clock edge. We
  // hold the output high until rst_n is first seen low, so that first assertion falls everywhere.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_latch begin
    if (!rst_n) begin
      reset_seen = 1'b1;
    end
  end

  assign rst_sync_n = sync_q[1] || (rst_n && !reset_seen);

`endif

endmodule
