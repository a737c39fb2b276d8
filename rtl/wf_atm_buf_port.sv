// Data buffer port shared by the memory interface and the atomics unit, atomics first.
// Every atomic makes exactly one read and one write, so the memory interface loses at most one
// cycle per atomic and cannot starve.
module wf_atm_buf_port
  import wf_pkg::*;
(
    // Memory interface side
    input  logic    mem_buf_rd_valid,
    input  buf_rd_t mem_buf_rd,
    output logic    buf_mem_rd_ready,
    input  logic    mem_buf_wr_valid,
    input  buf_wr_t mem_buf_wr,
    output logic    buf_mem_wr_ready,

    // Atomics side
    input  logic    atm_rd_valid,
    input  buf_rd_t atm_rd,
    output logic    atm_rd_ready,
    input  logic    atm_wr_valid,
    input  buf_wr_t atm_wr,
    output logic    atm_wr_ready,

    // Data buffer side
    output logic    port_rd_valid,
    output buf_rd_t port_rd,
    input  logic    port_rd_ready,
    output logic    port_wr_valid,
    output buf_wr_t port_wr,
    input  logic    port_wr_ready
);

  // Reads
  assign port_rd_valid    = atm_rd_valid || mem_buf_rd_valid;
  assign port_rd          = atm_rd_valid ? atm_rd : mem_buf_rd;
  assign atm_rd_ready     = port_rd_ready;
  assign buf_mem_rd_ready = port_rd_ready && !atm_rd_valid;

  // Writes
  assign port_wr_valid    = atm_wr_valid || mem_buf_wr_valid;
  assign port_wr          = atm_wr_valid ? atm_wr : mem_buf_wr;
  assign atm_wr_ready     = port_wr_ready;
  assign buf_mem_wr_ready = port_wr_ready && !atm_wr_valid;

endmodule
