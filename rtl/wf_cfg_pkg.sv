// Sizes of the slice that scale with its entries, full-size configuration
package wf_cfg_pkg;

  // Tracker and its pools
  localparam int unsigned TRK_ENTRIES = 128;
  localparam int unsigned RSV_VICTIM = 4;
  localparam int unsigned RSV_IO = 8;
  localparam int unsigned RSV_EVICT = 4;

  // Grants a retry pool may hold unspent
  localparam int unsigned GRANT_CAP = 4;

  // I/O writes an I/O agent may have in flight, at most RSV_IO
  localparam int unsigned IO_WRITE_WINDOW = 8;

  // Memory side
  localparam int unsigned READ_SLOTS = 64;
  localparam int unsigned MEM_WQ_ENTRIES = 16;
  localparam int unsigned MEM_WR_PENDING = 64;
  localparam int unsigned EVICT_SLOTS = 16;
  localparam int unsigned MD_WB_ENTRIES = 64;

endpackage
