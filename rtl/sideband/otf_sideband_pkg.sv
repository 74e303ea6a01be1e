// Sideband unit definitions

package otf_sideband_pkg;
  import otf_pkg::*;

  localparam int unsigned SbAddrW = $clog2(SbBufDepth);
  localparam int unsigned SbPtrW = SbAddrW + 1;
  localparam int unsigned SbSentW = $clog2(SbCap + 1);
  localparam int unsigned SbStampW = 16;
  localparam int unsigned SbQueueDepth = SbBufDepth;

  // Cycles from the take of a word to its offer to the vertex finder
  localparam int unsigned SbLatency = 4;

  // Event buffer entry
  typedef struct packed {
    logic held;
    logic sent;
    logic bank;
    logic [OutW-1:0] word;
  } sb_buf_t;

  // Decision written beside the buffer, per sent track or per trailer
  typedef struct packed {
    logic removed;
    logic [SbCountW-1:0] count;
    logic [SbSides-1:0] missing;
  } sb_aux_t;

  // Event waiting for its decision
  typedef struct packed {
    logic [TagW-1:0] tag;
    logic bank;
    logic [SbStampW-1:0] stamp;
    logic [SbSides-1:0][SbSentW-1:0] sent;
    logic [SbPtrW-1:0] ptr;
  } sb_event_t;

  // Track sent to a neighbour, kept for the decision
  typedef struct packed {
    sb_track_t beat;
    logic side;
    logic [SbAddrW-1:0] addr;
  } sb_sent_t;

endpackage
