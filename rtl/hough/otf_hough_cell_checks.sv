// Hough cell checks

module otf_hough_cell_checks
  import otf_pkg::*;
  import otf_hough_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic      [WriteQueueCountW-1:0] queue_count,
    input logic      [                 1:0] push_count,
    input logic                             pop,
    input logic                             head_hbuf,
    input logic                             s2_valid,
    input logic                             s2_hbuf,
    input logic      [            RowW-1:0] s2_row,
    input bin_word_t                        old_word,
    input bin_word_t                        new_word,
    input logic                             fill_we,
    input wipe_t                            wipe,
    input logic                             rd_en,
    input logic                             rd_hbuf,
    input logic      [         NumBufs-1:0] busy
);

  // Write queue bounds
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(queue_count) + 32'(push_count) - 32'(pop)) <= WriteQueueDepth)
  else $error("write queue overflow");

  // The fill never meets a scan read or clear in one buffer
  assert property (@(posedge clk) disable iff (!rst_n) (pop && rd_en) |-> (head_hbuf != rd_hbuf))
  else $error("fill read and scan read of one buffer");

  assert property (@(posedge clk) disable iff (!rst_n)
      (fill_we && wipe.en) |-> (!wipe.all && (wipe.hbuf != s2_hbuf)))
  else $error("fill write and clear of one buffer");

  assert property (@(posedge clk) disable iff (!rst_n) (rd_en && !wipe.all) |-> !busy[rd_hbuf])
  else $error("scan read of a buffer with pending fill writes");

  // Shadow copy of both memories: the modified word must be the last word written there
  bin_word_t shadow[NumBufs][NumRows];
  logic [NumBufs-1:0][NumRows-1:0] known_q;

  // Plain always block: the known flags start cleared and live across resets like the memories
  always @(posedge clk) begin
    if (s2_valid && known_q[s2_hbuf][s2_row]) begin
      assert (old_word == shadow[s2_hbuf][s2_row])
      else $error("stale bin word at buffer %0d row %0d", s2_hbuf, s2_row);
    end
    if (fill_we) begin
      shadow[s2_hbuf][s2_row]  <= new_word;
      known_q[s2_hbuf][s2_row] <= 1'b1;
    end
    if (wipe.en) begin
      for (int unsigned b = 0; b < NumBufs; b++) begin
        if (wipe.all || wipe.hbuf == 1'(b)) begin
          shadow[b][wipe.row]  <= '0;
          known_q[b][wipe.row] <= 1'b1;
        end
      end
    end
  end

  initial known_q = '0;

endmodule

bind otf_hough_cell otf_hough_cell_checks u_checks (
    .clk        (clk),
    .rst_n      (rst_n),
    .queue_count(queue_count_q),
    .push_count (push_count),
    .pop        (pop),
    .head_hbuf  (head.hbuf),
    .s2_valid   (s2_valid_q),
    .s2_hbuf    (s2_q.hbuf),
    .s2_row     (s2_q.row),
    .old_word   (old_word),
    .new_word   (new_word),
    .fill_we    (fill_we),
    .wipe       (wipe),
    .rd_en      (rd.en),
    .rd_hbuf    (rd.hbuf),
    .busy       (busy)
);
