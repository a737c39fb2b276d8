// One-port 64 x 256 RAM: read data one cycle after the address, no write mask.
// Synthesis places the ASAP7 fakeram7_64x256 macro. The simulation model leaves the array
// uninitialised so tests can start from random contents; +wf_sram_zero clears it instead.
module wf_sram_64x256 #(
    localparam int unsigned DEPTH  = 64,
    localparam int unsigned WIDTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef SYNTHESIS

  fakeram7_64x256 u_macro (
      .clk    (clk),
      .ce_in  (ce),
      .we_in  (we),
      .addr_in(addr),
      .wd_in  (wdata),
      .rd_out (rdata)
  );

`else

  logic [WIDTH-1:0] mem[DEPTH];

  // Read data holds until the next read, a write leaves it unchanged
  always @(posedge clk) begin
    if (ce && we) begin
      mem[addr] <= wdata;
    end
    if (ce && !we) begin
      rdata <= mem[addr];
    end
  end

  initial begin
    if ($test$plusargs("wf_sram_zero")) begin
      for (int unsigned row = 0; row < DEPTH; row++) begin
        mem[row] = '0;
      end
    end
  end

  // Testbench access
  function automatic logic [WIDTH-1:0] backdoor_read(input logic [ADDR_W-1:0] row);
    return mem[row];
  endfunction

  task automatic backdoor_write(input logic [ADDR_W-1:0] row, input logic [WIDTH-1:0] data);
    mem[row] = data;
  endtask

`endif

endmodule
