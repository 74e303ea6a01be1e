// Scan checks

`include "otf_checks.svh"

module otf_scan_checks
  import otf_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        sweep_done,
    input logic       [CandCountW-1:0] sweep_count,
    input logic                        hbuf,
    input logic                        sweeping,
    input logic                        fill_done,
    input logic                        fill_buf,
    input logic       [           1:0] filled,
    input logic                        start_valid,
    input logic                        start_ready,
    input event_rec_t                  start_rec,
    input logic                        done_valid,
    input logic                        done_ready,
    input logic       [     SlotW-1:0] done_slot,
    input logic       [CandCountW-1:0] done_count,
    input logic       [   EvFlagW-1:0] done_flags,
    input logic                        cand_valid,
    input logic                        cand_ready,
    input cand_beat_t                  cand_beat,
    input logic                        rd_en,
    input logic                        rd_buf,
    input logic                        clr_en,
    input logic                        clr_buf,
    input logic                        release_valid,
    input logic                        release_buf
);

  // Out of reset at this edge and the one before
  `OTF_SETTLED(settled, clk, rst_n);

  // Valid holds its payload until ready
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && start_valid && !start_ready |=> (start_valid && $stable(
      start_rec
  )))
  else $error("start request changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      settled && done_valid && !done_ready |=> (done_valid && $stable(
      {done_slot, done_count, done_flags}
  )))
  else $error("done changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      settled && cand_valid && !cand_ready |=> (cand_valid && $stable(
      cand_beat
  )))
  else $error("candidate beat changed before it was accepted");

  // A buffer is reported filled once per event
  assert property (@(posedge clk) disable iff (!rst_n) fill_done |-> !filled[fill_buf])
  else $error("second fill of a buffer that was not swept");

  // Reads, clears and the release stay on the buffer of the event
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> (rd_buf == hbuf))
  else $error("read of another buffer");

  assert property (@(posedge clk) disable iff (!rst_n) clr_en |-> (clr_buf == hbuf))
  else $error("clear of another buffer");

  assert property (@(posedge clk) disable iff (!rst_n)
      (release_valid && sweeping) |-> (release_buf != hbuf))
  else $error("release of the buffer being swept");

  assert property (@(posedge clk) disable iff (!rst_n) settled && release_valid |=> !release_valid)
  else $error("release longer than one cycle");

  // Beat structure: the header beat holds the first hits, full beats until the last, ids in order
  logic in_cand_q;
  logic [1:0] beats_q;
  int unsigned hits_q;
  int unsigned next_cand;
  int unsigned swept_counts[$];
  logic beat_fire;
  int unsigned beat_hits;
  int unsigned hdr_hits;

  assign beat_fire = cand_valid && cand_ready;

  always_comb begin
    beat_hits = 0;
    for (int unsigned k = 0; k < CandBeatHits; k++) beat_hits += 32'(cand_beat.hit_valid[k]);
    hdr_hits = 0;
    for (int unsigned l = 0; l < NumLayers; l++) hdr_hits += 32'(cand_beat.hdr.counts[l]);
  end

  // The expected ids live in a queue of the swept events' counts, updated in order within the cycle
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      in_cand_q <= 1'b0;
      beats_q   <= '0;
      hits_q    <= 0;
      next_cand = 0;
      swept_counts.delete();
    end else begin
      if (sweep_done && sweep_count != '0) begin
        swept_counts.push_back(32'(sweep_count));
      end
      if (beat_fire) begin
        assert (cand_beat.hit_valid != '0 &&
                ((cand_beat.hit_valid & (cand_beat.hit_valid + 1'b1)) == '0))
        else $error("beat positions not packed from 0");
        assert (cand_beat.last || cand_beat.hit_valid == '1)
        else $error("beat before the last one not full");
        if (cand_beat.header) begin
          if (swept_counts.size() != 0 && next_cand == swept_counts[0]) begin
            void'(swept_counts.pop_front());
            next_cand = 0;
          end
          assert (!in_cand_q)
          else $error("header inside a candidate");
          assert (32'(cand_beat.hdr.cand) == next_cand && next_cand < MaxCands)
          else $error("candidate id %0d out of order", cand_beat.hdr.cand);
          assert (!cand_beat.last || beat_hits == hdr_hits)
          else $error("one-beat candidate with %0d hits, header counts %0d", beat_hits, hdr_hits);
          in_cand_q <= !cand_beat.last;
          beats_q   <= 2'd1;
          hits_q    <= beat_hits;
          next_cand = next_cand + 1;
        end else begin
          assert (in_cand_q)
          else $error("beat without a header");
          assert (beats_q < 2'd3)
          else $error("more than three beats");
          assert (!cand_beat.last || hits_q + beat_hits == hdr_hits)
          else $error("candidate with %0d hits, header counts %0d", hits_q + beat_hits, hdr_hits);
          beats_q <= beats_q + 1'b1;
          hits_q  <= hits_q + beat_hits;
          if (cand_beat.last) in_cand_q <= 1'b0;
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule

bind otf_scan otf_scan_checks u_checks (
    .clk          (clk),
    .rst_n        (rst_n),
    .sweep_done   (sweep_done),
    .sweep_count  (cand_count),
    .hbuf         (rec_q.hbuf),
    .sweeping     (front_q == FrontRun),
    .fill_done    (bin.fill_done),
    .fill_buf     (bin.fill_buf),
    .filled       (filled_q),
    .start_valid  (slot.start_valid),
    .start_ready  (slot.start_ready),
    .start_rec    (slot.start_rec),
    .done_valid   (slot.done_valid),
    .done_ready   (slot.done_ready),
    .done_slot    (slot.done_slot),
    .done_count   (slot.done_count),
    .done_flags   (slot.done_flags),
    .cand_valid   (cand.valid),
    .cand_ready   (cand.ready),
    .cand_beat    (cand.beat),
    .rd_en        (bin.rd_en),
    .rd_buf       (bin.rd_buf),
    .clr_en       (bin.clr_en),
    .clr_buf      (bin.clr_buf),
    .release_valid(fill.release_valid),
    .release_buf  (fill.release_buf)
);
