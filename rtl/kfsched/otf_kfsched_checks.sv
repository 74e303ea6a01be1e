// Kalman scheduler checks

module otf_kfsched_checks
  import otf_pkg::*;
#(
    parameter int unsigned NUM_ENTRIES = 256,
    parameter int unsigned NUM_EVENTS = 4,
    localparam int unsigned HeldW = $clog2(NUM_EVENTS + 1),
    localparam int unsigned CountW = $clog2(NUM_ENTRIES + 1) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic cand_valid,
    input logic cand_ready,
    input logic cand_header,
    input logic cand_last,

    input logic   track_valid,
    input logic   track_ready,
    input track_t track,

    input logic [HeldW-1:0] events_held,
    input logic             hit_dropped,
    input logic             idle
);

  logic in_cand_q;
  logic track_wait_q;
  track_t track_q;
  logic [CountW-1:0] held_q;
  logic header_accept;
  logic track_accept;

  assign header_accept = cand_valid && cand_ready && cand_header;
  assign track_accept  = track_valid && track_ready;

  // Candidates held: admitted and not yet retired
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_cand_q <= 1'b0;
      track_wait_q <= 1'b0;
      held_q <= '0;
    end else begin
      if (cand_valid && cand_ready) in_cand_q <= !cand_last;
      track_wait_q <= track_valid && !track_ready;
      held_q <= held_q + CountW'(header_accept) - CountW'(track_accept);
    end
  end

  always_ff @(posedge clk) begin
    track_q <= track;
  end

  // Beat order from the scan
  assert property (@(posedge clk) !rst_n || !(cand_valid && cand_ready) || (cand_header != in_cand_q))
  else $error("kfsched: header and hit beats out of order");

  assert property (@(posedge clk) !rst_n || !(header_accept && cand_last))
  else $error("kfsched: candidate without hit beats");

  assert property (@(posedge clk) !rst_n || !hit_dropped)
  else $error("kfsched: fifth hit of a layer or layer number above 5");

  // Every admitted candidate retires once
  assert property (@(posedge clk) !rst_n || !track_accept || (held_q != '0) || header_accept)
  else $error("kfsched: track without an admitted candidate");

  assert property (@(posedge clk) !rst_n || (held_q <= CountW'(NUM_ENTRIES)))
  else $error("kfsched: more candidates held than entries");

  assert property (@(posedge clk) !rst_n || !idle || (held_q == '0))
  else $error("kfsched: idle with candidates held");

  // Events held
  assert property (@(posedge clk) !rst_n || (events_held <= HeldW'(NUM_EVENTS)))
  else $error("kfsched: more than %0d events held", NUM_EVENTS);

  // Track handshake. The formal harness leaves the track contents free, so it checks only that the track stays
  // valid.
  assert property (@(posedge clk) !rst_n || !track_wait_q || track_valid)
  else $error("kfsched: track dropped before it was taken");

`ifndef FORMAL
  assert property (@(posedge clk) !rst_n || !track_wait_q || (track == track_q))
  else $error("kfsched: track changed before it was taken");
`endif

endmodule

bind otf_kfsched otf_kfsched_checks #(
    .NUM_ENTRIES(NUM_ENTRIES),
    .NUM_EVENTS (NUM_EVENTS)
) u_checks (
    .clk        (clk),
    .rst_n      (rst_n),
    .cand_valid (cand.valid),
    .cand_ready (cand.ready),
    .cand_header(cand.beat.header),
    .cand_last  (cand.beat.last),
    .track_valid(track.valid),
    .track_ready(track.ready),
    .track      (track.trk),
    .events_held(events_held),
    .hit_dropped(hit_dropped),
    .idle       (idle)
);
