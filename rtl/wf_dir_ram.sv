// Directory array: 8 banks of ROWS rows of ROW_W bits, each bank built from one-port 256-bit
// wide RAMs side by side (SF: 256 x 768 in three 256 x 256, MD: 64 x 512 in two 64 x 256).
// A bank takes either the one read or a write in a cycle; writes always carry a whole row.
module wf_dir_ram
  import wf_pkg::*;
#(
    parameter  int unsigned ROWS    = SF_ROWS,
    parameter  int unsigned ROW_W   = SF_ROW_W,
    localparam int unsigned ROW_A_W = $clog2(ROWS),
    localparam int unsigned MACRO_W = 256,
    localparam int unsigned MACROS  = ROW_W / MACRO_W
) (
    input logic clk,
    input logic rst_n,

    input logic                  rd_valid,
    input logic [DIR_BANK_W-1:0] rd_bank,
    input logic [   ROW_A_W-1:0] rd_row,

    input logic [DIR_BANKS-1:0] wr_bank_en,
    input logic [  ROW_A_W-1:0] wr_row,
    input logic [    ROW_W-1:0] wr_data,

    output logic [ROW_W-1:0] rd_data
);

  logic [ DIR_BANKS-1:0][ROW_W-1:0] bank_rd_data;
  logic [DIR_BANK_W-1:0]            rd_bank_q;

  for (genvar bank = 0; bank < DIR_BANKS; bank++) begin : g_bank
    logic               rd_sel;
    logic               ce;
    logic [ROW_A_W-1:0] addr;

    assign rd_sel = rd_valid && (rd_bank == DIR_BANK_W'(bank));
    assign ce     = rd_sel || wr_bank_en[bank];
    assign addr   = wr_bank_en[bank] ? wr_row : rd_row;

    for (genvar macro = 0; macro < MACROS; macro++) begin : g_macro
      if (ROWS == 256) begin : g_256
        wf_sram_256x256 u_sram (
            .clk  (clk),
            .ce   (ce),
            .we   (wr_bank_en[bank]),
            .addr (addr),
            .wdata(wr_data[macro*MACRO_W+:MACRO_W]),
            .rdata(bank_rd_data[bank][macro*MACRO_W+:MACRO_W])
        );
      end else if (ROWS == 64) begin : g_64
        wf_sram_64x256 u_sram (
            .clk  (clk),
            .ce   (ce),
            .we   (wr_bank_en[bank]),
            .addr (addr),
            .wdata(wr_data[macro*MACRO_W+:MACRO_W]),
            .rdata(bank_rd_data[bank][macro*MACRO_W+:MACRO_W])
        );
      end else begin : g_no_macro
        $error("wf_dir_ram: no RAM macro with %0d rows", ROWS);
      end
    end
  end

  // Bank of the read in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_bank_q <= '0;
    end else if (rd_valid) begin
      rd_bank_q <= rd_bank;
    end
  end

  assign rd_data = bank_rd_data[rd_bank_q];

endmodule
