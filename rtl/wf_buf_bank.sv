// One data buffer bank: a row of one beat per two slots, with per-byte even parity, in five
// register files
module wf_buf_bank
  import wf_pkg::*;
#(
    localparam int unsigned ROW_W = TRK_ID_W - 1
) (
    input logic clk,

    input logic                   wr_en,
    input logic       [ROW_W-1:0] wr_row,
    input beat_data_t             wr_data,
    input beat_be_t               wr_be,
    input logic                   wr_par_flip,

    input  logic                   rd_en,
    input  logic       [ROW_W-1:0] rd_row,
    output beat_data_t             rd_data,
    output logic                   rd_par_err
);

  localparam int unsigned RF_W = 64;
  localparam int unsigned RF_COUNT = 5;
  localparam int unsigned WORD_W = RF_W * RF_COUNT;
  localparam int unsigned SPARE_W = WORD_W - DATA_W - PARITY_W;

  logic [PARITY_W-1:0] wr_parity;
  logic [  WORD_W-1:0] wr_word;
  logic [  WORD_W-1:0] wr_mask;
  logic [  WORD_W-1:0] rd_word;
  logic [  DATA_W-1:0] wr_data_mask;
  logic [PARITY_W-1:0] rd_parity;
  logic [PARITY_W-1:0] rd_byte_bad;

  // Write word with parity, mask from byte enables. An injected error inverts every byte's parity.
  always_comb begin
    for (int b = 0; b < BE_W; b++) begin
      wr_parity[b] = (^wr_data[8*b+:8]) ^ wr_par_flip;
      wr_data_mask[8*b+:8] = {8{wr_be[b]}};
    end
  end

  assign wr_word = {{SPARE_W{1'b0}}, wr_parity, wr_data};
  assign wr_mask = {{SPARE_W{1'b0}}, wr_be, wr_data_mask};

  for (genvar i = 0; i < RF_COUNT; i++) begin : g_rf
    wf_rf_64x64 #(
        .ROWS(TRK_ENTRIES / 2)
    ) u_rf (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_row),
        .rd_data(rd_word[RF_W*i+:RF_W]),
        .wr_en  (wr_en),
        .wr_addr(wr_row),
        .wr_data(wr_word[RF_W*i+:RF_W]),
        .wr_mask(wr_mask[RF_W*i+:RF_W])
    );
  end

  // Parity check
  assign rd_data   = rd_word[DATA_W-1:0];
  assign rd_parity = rd_word[DATA_W+:PARITY_W];

  always_comb begin
    for (int b = 0; b < BE_W; b++) begin
      rd_byte_bad[b] = ^{rd_data[8*b+:8], rd_parity[b]};
    end
  end

  assign rd_par_err = |rd_byte_bad;

  logic unused_spare;
  assign unused_spare = ^rd_word[WORD_W-1:DATA_W+PARITY_W];

endmodule
