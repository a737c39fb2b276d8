// Sizes of the slice that scale with its entries, small configuration for layout
package wf_cfg_pkg;

  // Tracker and its pools
  localparam int unsigned TRK_ENTRIES = 16;
  localparam int unsigned RSV_VICTIM = 2;
  localparam int unsigned RSV_IO = 2;
  localparam int unsigned RSV_EVICT = 2;

  // Grants a retry pool may hold unspent
  localparam int unsigned GRANT_CAP = 2;

  // I/O writes an I/O agent may have in flight, at most RSV_IO
  localparam int unsigned IO_WRITE_WINDOW = 2;

  // Memory side
  localparam int unsigned READ_SLOTS = 8;
  localparam int unsigned MEM_WQ_ENTRIES = 4;
  localparam int unsigned MEM_WR_PENDING = 8;
  localparam int unsigned EVICT_SLOTS = 4;
  localparam int unsigned MD_WB_ENTRIES = 8;

endpackage
