// Refit queue checks

module otf_refit_queue_checks #(
    parameter int unsigned SLOTS = 64
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     in_take,
    input logic                     decide,
    input logic                     decide_keep,
    input logic [$clog2(SLOTS)-1:0] decide_slot,
    input logic                     read,
    input logic                     sent,
    input logic [$clog2(SLOTS)-1:0] out_slot_q,
    input logic [$clog2(SLOTS)-1:0] wr_slot_q,
    input logic [        SLOTS-1:0] busy_q,
    input logic [  $clog2(SLOTS):0] kept_count_q
);

  // Slots are written only while free and released only while held
  assert property (@(posedge clk) disable iff (!rst_n) in_take |-> !busy_q[wr_slot_q])
  else $error("refit queue: write into a held slot");

  assert property (@(posedge clk) disable iff (!rst_n) decide |-> busy_q[decide_slot])
  else $error("refit queue: decision for a free slot");

  assert property (@(posedge clk) disable iff (!rst_n) sent |-> busy_q[out_slot_q])
  else $error("refit queue: output from a free slot");

  assert property (@(posedge clk) disable iff (!rst_n)
      decide && !decide_keep && sent |-> decide_slot != out_slot_q)
  else $error("refit queue: slot released twice");

  // Kept queue bounds
  assert property (@(posedge clk) disable iff (!rst_n) read |-> kept_count_q != '0)
  else $error("refit queue: read from an empty kept queue");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(kept_count_q) <= SLOTS)
  else $error("refit queue: kept queue overflow");

endmodule

bind otf_refit_queue otf_refit_queue_checks #(
    .SLOTS(otf_refit_pkg::RefitSlots)
) u_checks (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_take     (in_take),
    .decide      (decide),
    .decide_keep (decide_keep),
    .decide_slot (decide_slot),
    .read        (read),
    .sent        (sent),
    .out_slot_q  (out_slot_q),
    .wr_slot_q   (wr_slot_q),
    .busy_q      (busy_q),
    .kept_count_q(kept_count_q)
);
