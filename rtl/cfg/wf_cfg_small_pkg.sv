// Sizes of the slice that scale with its entries, small configuration for layout
package wf_cfg_pkg;

  // Tracker and its pools. Each I/O agent keeps a reserve for all of its writes in flight, so
  // the tracker cannot shrink below 32 entries.
  localparam int unsigned TRK_ENTRIES = 32;
  localparam int unsigned RSV_VICTIM = 2;
  localparam int unsigned RSV_IO = 8;
  localparam int unsigned RSV_EVICT = 2;

  // Memory side
  localparam int unsigned READ_SLOTS = 8;
  localparam int unsigned MEM_WQ_ENTRIES = 4;
  localparam int unsigned MEM_WR_PENDING = 8;
  localparam int unsigned EVICT_SLOTS = 4;
  localparam int unsigned MD_WB_ENTRIES = 8;

endpackage
