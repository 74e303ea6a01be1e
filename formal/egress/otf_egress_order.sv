// Egress trailer order

module otf_egress_order
  import otf_pkg::*;
#(
    parameter int unsigned COUNT_W = 12
) (
    input logic            clk,
    input logic            rst_n,
    input logic            start,
    input logic [TagW-1:0] start_tag,
    input logic            lost,
    input logic            trailer_out,
    input logic [TagW-1:0] trailer_tag,
    input logic            watch_pick
);

  // Events due and one watched event. The watched event is taken at a start chosen by watch_pick, and it is
  // preceded by the events due at that start.
  logic [COUNT_W-1:0] pending_q;
  logic [COUNT_W-1:0] ahead_q;
  logic [TagW-1:0] watch_tag_q;
  logic watching_q;
  logic newest_q;
  logic watch_start;

  assign watch_start = start && watch_pick && !watching_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q  <= '0;
      watching_q <= 1'b0;
      newest_q   <= 1'b0;
    end else begin
      pending_q <= pending_q + COUNT_W'(start) - COUNT_W'(lost) - COUNT_W'(trailer_out);
      if (start) newest_q <= watch_start;

      // Drop the watch when its trailer leaves, or when it is the newest event and its trailer is lost
      if (watch_start) watching_q <= 1'b1;
      else if (watching_q && trailer_out && (ahead_q == '0)) watching_q <= 1'b0;
      else if (watching_q && newest_q && lost) watching_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (watch_start) begin
      ahead_q <= pending_q - COUNT_W'(trailer_out);
      watch_tag_q <= start_tag;
    end else if (watching_q && trailer_out) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

`ifdef FORMAL
  a_order_due :
  assert property (@(posedge clk) !rst_n || !trailer_out || (pending_q != '0));
  a_order_tag :
  assert property (@(posedge clk) !rst_n || !(watching_q && trailer_out && (ahead_q == '0)) ||
      (trailer_tag == watch_tag_q));
`else
  assert property (@(posedge clk) disable iff (!rst_n) trailer_out |-> (pending_q != '0))
  else $error("egress order: trailer with no event due");

  assert property (@(posedge clk) disable iff (!rst_n)
      watching_q && trailer_out && (ahead_q == '0) |-> (trailer_tag == watch_tag_q))
  else $error("egress order: trailer of tag %0d where tag %0d was due", trailer_tag, watch_tag_q);
`endif

endmodule

`ifndef FORMAL
bind otf_egress otf_egress_order u_order (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (slot.start_valid && slot.start_ready),
    .start_tag  (slot.start_rec.tag),
    .lost       (stat.event_drop && stat.trailer_lost),
    .trailer_out(out.valid && out.ready && out.word[otf_pkg::OutW-1]),
    .trailer_tag(out.word[otf_pkg::OutW-2-:otf_pkg::TagW]),
    .watch_pick (1'b1)
);
`endif
