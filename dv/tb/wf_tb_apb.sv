// APB requester with read and write tasks
module wf_tb_apb
  import wf_pkg::*;
  import wf_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic                  apb_home_psel,
    output logic                  apb_home_penable,
    output logic                  apb_home_pwrite,
    output logic [APB_ADDR_W-1:0] apb_home_paddr,
    output logic [APB_DATA_W-1:0] apb_home_pwdata,
    input  logic [APB_DATA_W-1:0] home_apb_prdata,
    input  logic                  home_apb_pready,
    input  logic                  home_apb_pslverr
);

  localparam int TIMEOUT = 1000;

  longint transfers;
  longint last_wait;

  initial begin
    apb_home_psel = 1'b0;
    apb_home_penable = 1'b0;
    apb_home_pwrite = 1'b0;
    apb_home_paddr = '0;
    apb_home_pwdata = '0;
    transfers = 0;
  end

  // PREADY is low in reset and in the first cycle out of it, high after that
  int out_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n || dut_was_in_reset()) begin
      out_cycles = 0;
      if (home_apb_pready || home_apb_pslverr || home_apb_prdata != '0)
        tb_error("apb: PREADY, PSLVERR or PRDATA not low during reset");
    end else begin
      out_cycles++;
      if (out_cycles > 1) tb_check(home_apb_pready, "apb: PREADY low out of reset");
      if (!(apb_home_psel && apb_home_penable && !apb_home_pwrite))
        tb_check(home_apb_prdata == '0, $sformatf(
                 "apb: PRDATA %h outside the access phase of a read", home_apb_prdata));
    end
  end

  // One transfer: setup phase, then access until PREADY
  task automatic transfer(input bit write, input logic [APB_ADDR_W-1:0] addr,
                          input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                          output bit err);
    int waited;
    // Drive on the falling edge so the slice and its checker sample settled values
    @(negedge clk);
    apb_home_psel = 1'b1;
    apb_home_penable = 1'b0;
    apb_home_pwrite = write;
    apb_home_paddr = addr;
    apb_home_pwdata = wdata;
    @(negedge clk);
    apb_home_penable = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(home_apb_pready && rst_n) && waited < TIMEOUT);
    rdata = home_apb_prdata;
    err   = home_apb_pslverr;
    if (waited >= TIMEOUT) begin
      tb_error($sformatf("apb: no PREADY for %s of %h", write ? "write" : "read", addr));
      err = 1;
    end
    last_wait = waited;
    transfers++;
    @(negedge clk);
    apb_home_psel = 1'b0;
    apb_home_penable = 1'b0;
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                           output bit err);
    logic [APB_DATA_W-1:0] unused;
    transfer(1'b1, addr, data, unused, err);
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                          output bit err);
    transfer(1'b0, addr, '0, data, err);
  endtask

endmodule
