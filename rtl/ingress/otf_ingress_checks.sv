// Ingress checks

module otf_ingress_checks
  import otf_pkg::*;
#(
    parameter int unsigned NUM_LINKS = 12
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       go,
    input logic       [          1:0] busy,
    input logic       [HitCountW-1:0] count,
    input logic       [NumLayers-1:0] lane_valid,
    input lane_hit_t  [NumLayers-1:0] lane_hit,
    input logic                       lane_eoe,
    input logic                       ev_valid,
    input logic                       ev_ready,
    input event_rec_t                 ev_rec,
    input logic                       release_valid,
    input logic                       release_buf,
    input logic       [NUM_LINKS-1:0] take,
    input logic       [NUM_LINKS-1:0] consume,
    input logic       [NUM_LINKS-1:0] parked,
    input logic                       ev_open
);

  // Lane cycles only when the fill allowed them
  assert property (@(posedge clk) disable iff (!rst_n) ((|lane_valid) || lane_eoe) |-> $past(go))
  else $error("ingress: lane output while the fill was held");

  assert property (@(posedge clk) disable iff (!rst_n) lane_eoe |-> (lane_valid == '0))
  else $error("ingress: hit in the end-of-event cycle");

  // Indices of one cycle are consecutive in lane order
  logic index_ok;

  always_comb begin
    logic seen;
    logic [HitIdxW-1:0] previous;
    index_ok = 1'b1;
    seen = 1'b0;
    previous = '0;
    for (int unsigned l = 0; l < NumLayers; l++) begin
      if (lane_valid[l]) begin
        if (seen && (lane_hit[l].idx != previous + 1'b1)) index_ok = 1'b0;
        seen = 1'b1;
        previous = lane_hit[l].idx;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) index_ok)
  else $error("ingress: lane indices of one cycle not consecutive");

  assert property (@(posedge clk) disable iff (!rst_n) count <= HitCountW'(MaxHits))
  else $error("ingress: hit count above the cap");

  // Record handshake holds until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      (ev_valid && !ev_ready) |=> (ev_valid && $stable(
      ev_rec
  )))
  else $error("ingress: event record withdrawn or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) ev_valid |-> (ev_rec.hit_count <= HitCountW'(MaxHits)))
  else $error("ingress: record hit count above the cap");

  // Buffers are released only while busy
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> busy[release_buf])
  else $error("ingress: release of buffer %0d that is not busy", release_buf);

  // Zipper takes within an open event, markers consumed only when parked
  assert property (@(posedge clk) disable iff (!rst_n) (|take) |-> ev_open)
  else $error("ingress: hit taken outside an event");

  for (genvar l = 0; l < NUM_LINKS / 2; l++) begin : g_take
    assert property (@(posedge clk) disable iff (!rst_n) !(take[2*l] && take[2*l+1]))
    else $error("ingress: lane %0d took from both links", l);
  end

  assert property (@(posedge clk) disable iff (!rst_n) (consume & ~parked) == '0)
  else $error("ingress: marker consumed from a link that is not parked");

endmodule

`ifndef SYNTHESIS
bind otf_ingress otf_ingress_checks #(
    .NUM_LINKS(NUM_LINKS)
) u_checks (
    .clk          (clk),
    .rst_n        (rst_n),
    .go           (u_alloc.go),
    .busy         (u_alloc.busy),
    .count        (u_alloc.count),
    .lane_valid   (lane.valid),
    .lane_hit     (lane.hit),
    .lane_eoe     (lane.eoe),
    .ev_valid     (ev.valid),
    .ev_ready     (ev.ready),
    .ev_rec       (ev.rec),
    .release_valid(fill.release_valid),
    .release_buf  (fill.release_buf),
    .take         (take),
    .consume      (consume),
    .parked       (parked),
    .ev_open      (ev_open)
);
`endif
