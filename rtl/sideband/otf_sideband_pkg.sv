// Sideband unit definitions

package otf_sideband_pkg;
  import otf_pkg::*;

  localparam int unsigned SbAddrW = $clog2(SbBufDepth);
  localparam int unsigned SbPtrW = SbAddrW + 1;
  localparam int unsigned SbIndexW = $clog2(SbCap);
  localparam int unsigned SbSentW = $clog2(SbCap + 1);
  localparam int unsigned SbSlotW = $clog2(SbEvents);
  localparam int unsigned SbSeqW = SbSlotW + 1;
  localparam int unsigned SbTimerW = SbTimeoutW + 1;

  // Cycles from the take of a word to its offer to the vertex finder
  localparam int unsigned SbLatency = 4;

  // Event buffer entry
  typedef struct packed {
    logic held;
    logic sent;
    logic side;
    logic [SbIndexW-1:0] index;
    logic bank;
    logic [OutW-1:0] word;
  } sb_buf_t;

  // Event whose trailer has been taken
  typedef struct packed {
    logic [TagW-1:0] tag;
    logic bank;
    logic held;
    logic [SbPtrW-1:0] ptr;
    logic [SbSides-1:0][SbSentW-1:0] sent;
  } sb_slot_t;

  // Decision of an event
  typedef struct packed {
    logic [SbSides-1:0][SbCap-1:0] remove;
    logic [SbCountW-1:0] count;
    logic [SbSides-1:0] missing;
  } sb_record_t;

endpackage
