module wf_data_buf
  import wf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic    mem_buf_wr_valid,
    input  buf_wr_t mem_buf_wr,
    output logic    buf_mem_wr_ready,
    input  logic    ing_buf_wr_valid,
    input  buf_wr_t ing_buf_wr,
    output logic    buf_ing_wr_ready,

    input  logic       egr_buf_rd_valid,
    input  buf_rd_t    egr_buf_rd,
    output logic       buf_egr_rd_ready,
    output buf_rdata_t buf_egr_rdata,
    input  logic       mem_buf_rd_valid,
    input  buf_rd_t    mem_buf_rd,
    output logic       buf_mem_rd_ready,
    output buf_rdata_t buf_mem_rdata,

    output err_evt_t buf_ras_err
);
endmodule
