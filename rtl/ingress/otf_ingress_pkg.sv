// Ingress definitions

package otf_ingress_pkg;

  // Link FIFO
  localparam int unsigned FifoDepth = 256;
  localparam int unsigned FifoReserve = 4;
  localparam int unsigned HeadDepth = 3;

  // Start-up and timeout
  localparam int unsigned TimeoutW = 16;

  typedef enum logic [2:0] {
    ModeOff = 3'd0,
    ModeStart = 3'd1,
    ModeWait = 3'd2,
    ModeRun = 3'd3,
    ModeResync = 3'd4,
    ModeCatchup = 3'd5
  } link_mode_e;

  // Hit fields carried from a link to its lane
  typedef struct packed {
    logic [otf_pkg::ModuleW-1:0] module_id;
    logic signed [otf_pkg::LocalUW-1:0] u;
    logic signed [otf_pkg::LocalVW-1:0] v;
    logic signed [otf_pkg::BendW-1:0] bend;
  } stage_hit_t;

  // FIFO payload: a classified hit without its reserved bits, or a checked marker
  localparam int unsigned PayloadW = 2 + $bits(stage_hit_t);

  typedef struct packed {
    logic bad;
    logic wrong_layer;
    stage_hit_t fields;
  } hit_word_t;

  typedef struct packed {
    logic [PayloadW-otf_pkg::TagW-2:0] zero;
    logic ok;
    logic [otf_pkg::TagW-1:0] tag;
  } marker_word_t;

  typedef struct packed {
    logic loss;
    logic last;
    logic [PayloadW-1:0] payload;
  } fifo_entry_t;

  // Modulo-256 tag order
  function automatic logic tag_newer(input logic [otf_pkg::TagW-1:0] tag,
                                     input logic [otf_pkg::TagW-1:0] ref_tag);
    logic [otf_pkg::TagW-1:0] diff;
    diff = tag - ref_tag;
    return (diff != '0) && !diff[otf_pkg::TagW-1];
  endfunction

  function automatic logic tag_older(input logic [otf_pkg::TagW-1:0] tag,
                                     input logic [otf_pkg::TagW-1:0] ref_tag);
    logic [otf_pkg::TagW-1:0] diff;
    diff = tag - ref_tag;
    return diff[otf_pkg::TagW-1];
  endfunction

endpackage
