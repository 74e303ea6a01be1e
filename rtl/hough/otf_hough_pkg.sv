// Hough array definitions

package otf_hough_pkg;
  import otf_pkg::*;

  localparam int unsigned NumBufs = 2;

  // Lane input FIFO
  localparam int unsigned LaneFifoDepth = 128;
  localparam int unsigned LaneFifoCountW = $clog2(LaneFifoDepth + 3);
  localparam int unsigned HoldLevel = LaneFifoDepth - FillHoldMargin;

  // Cell write queue and the level that pauses the lane
  localparam int unsigned WriteQueueDepth = 6;
  localparam int unsigned WriteQueueCountW = $clog2(WriteQueueDepth + 1);
  localparam int unsigned WriteQueueStall = 4;

  // Reset clear walks every row, then waits for the lane stage and the write
  localparam int unsigned InitClearCycles = NumRows + 2;
  localparam int unsigned InitCountW = $clog2(InitClearCycles + 1);

  // Row number of a phiT edge
  localparam int unsigned EdgeRowW = HtPhiW - HtFracW;

  typedef struct packed {
    logic eoe;
    logic hbuf;
    ht_hit_t ht;
  } lane_entry_t;

  typedef struct packed {
    logic [RowW-1:0] row;
    logic [HitIdxW-1:0] idx;
    logic hbuf;
  } mark_t;

  typedef struct packed {
    logic hbuf;
    logic [RowW-1:0] row;
  } bin_addr_t;

  typedef struct packed {
    logic en;
    logic all;
    logic hbuf;
    logic [RowW-1:0] row;
  } wipe_t;

  typedef struct packed {
    logic en;
    logic hbuf;
    logic [RowW-1:0] row;
  } bin_rd_t;

endpackage
