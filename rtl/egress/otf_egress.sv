// Event reorder buffer and track output

module otf_egress #(
    parameter int unsigned NUM_SLOTS = 8
) (
    input  logic              clk,
    input  logic              rst_n,
           otf_slot_if.egress slot,
           otf_retire_if.dst  ret,
           otf_word_if.src    out,
    output otf_pkg::stat_t    stat,
    output logic              idle
);
  import otf_pkg::*;

  localparam int unsigned SlotIdW = $clog2(NUM_SLOTS);
  localparam int unsigned NumDropRecords = NUM_SLOTS + 1;
  localparam int unsigned OutFifoDepth = 4;

  if (SlotIdW != SlotW) begin : g_slot_width
    $fatal(1, "otf_egress: NUM_SLOTS must match the slot field of the package");
  end

  // Per-slot state
  logic [NUM_SLOTS-1:0] in_use_q;
  logic [NUM_SLOTS-1:0] done_q;
  event_rec_t rec_q[NUM_SLOTS];
  logic [CandCountW-1:0] cand_count_q[NUM_SLOTS];
  logic [EvFlagW-1:0] done_flags_q[NUM_SLOTS];
  logic [CandCountW-1:0] retired_q[NUM_SLOTS];
  logic [CandCountW-1:0] accepted_q[NUM_SLOTS];
  logic [NUM_SLOTS-1:0][MaxCands-1:0] bitmap_q;

  logic ready_q;
  logic start;
  logic any_free;
  logic [SlotIdW-1:0] free_slot;
  logic grant;
  logic drop;
  logic done;

  // Retirement stage
  logic ret_valid_q;
  retire_t ret_q;

  // Drop reporting
  logic drop_pending_q;
  logic drop_bank_q;
  logic drop_lost_q;
  logic queue_lost;

  // Order queue head
  logic head_valid;
  logic head_is_drop;
  logic [SlotIdW-1:0] head_slot;
  logic [TagW-1:0] head_tag;
  logic [TagW-1:0] head_last_index;
  logic head_bank;
  logic [EvFlagW-1:0] head_flags;
  logic [NumLinks-1:0] head_late_links;
  logic queue_empty;
  logic slot_complete;

  // Emission
  logic pop;
  logic pop_slot;
  logic [SlotIdW-1:0] cur_slot;
  logic rd_en;
  logic [SlotIdW-1:0] rd_slot;
  logic [CandIdW-1:0] rd_cand;
  logic issue_q;
  logic issue_trailer_q;
  logic [SlotIdW-1:0] issue_slot_q;
  logic issue_bank_q;
  logic [OutW-1:0] trailer_q;
  logic emit_busy;
  logic can_issue;
  logic [NUM_SLOTS-1:0][OutW-1:0] region_rdata;
  logic [OutW-1:0] issue_word;
  logic out_empty;

  // Drop report spacing
  // Only the type and the drop flag of the outgoing word are needed
  /* verilator lint_off UNUSEDSIGNAL */
  trailer_word_t out_trailer;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sent_out_q;
  logic report_drop;

  // Hold the ports closed during reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Grant the lowest free slot
  always_comb begin
    free_slot = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (!in_use_q[s]) free_slot = SlotIdW'(s);
    end
  end

  assign any_free = !(&in_use_q);
  assign slot.start_ready = ready_q && !drop_pending_q;
  assign slot.start_drop = !any_free;
  assign slot.start_slot = free_slot;
  assign start = slot.start_valid && slot.start_ready;
  assign grant = start && any_free;
  assign drop = start && !any_free;

  assign slot.done_ready = ready_q;
  assign done = slot.done_valid && slot.done_ready;

  // Slot bookkeeping
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use_q <= '0;
      done_q   <= '0;
    end else begin
      if (pop_slot) in_use_q[cur_slot] <= 1'b0;
      if (grant) begin
        in_use_q[free_slot] <= 1'b1;
        done_q[free_slot]   <= 1'b0;
      end
      if (done) done_q[slot.done_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (grant) rec_q[free_slot] <= slot.start_rec;
    if (done) begin
      cand_count_q[slot.done_slot] <= slot.done_count;
      done_flags_q[slot.done_slot] <= slot.done_flags;
    end
  end

  // Register each retirement
  assign ret.ready = ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_valid_q <= 1'b0;
    end else begin
      ret_valid_q <= ret.valid && ret.ready;
    end
  end

  always_ff @(posedge clk) begin
    if (ret.valid && ret.ready) ret_q <= ret.ret;
  end

  // Count retirements and record accepted ids
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    logic retire_here;

    assign retire_here = ret_valid_q && (ret_q.slot == SlotW'(s));

    always_ff @(posedge clk) begin
      if (grant && (free_slot == SlotIdW'(s))) begin
        retired_q[s]  <= '0;
        accepted_q[s] <= '0;
        bitmap_q[s]   <= '0;
      end else if (retire_here) begin
        retired_q[s] <= retired_q[s] + 1'b1;
        if (ret_q.accept) begin
          accepted_q[s] <= accepted_q[s] + 1'b1;
          bitmap_q[s][ret_q.cand] <= 1'b1;
        end
      end
    end

    // Track word region of this slot
    otf_ram_1r1w #(
        .Depth(MaxCands),
        .Width(OutW)
    ) u_region (
        .clk  (clk),
        .we   (retire_here && ret_q.accept),
        .waddr(ret_q.cand),
        .wdata(ret_q.word),
        .re   (rd_en && (rd_slot == SlotIdW'(s))),
        .raddr(rd_cand),
        .rdata(region_rdata[s])
    );
  end

  // Ordered queue of slot events and drop records
  otf_egress_queue #(
      .NUM_SLOTS       (NUM_SLOTS),
      .NUM_DROP_RECORDS(NumDropRecords)
  ) u_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .push_slot      (grant),
      .push_slot_id   (free_slot),
      .push_drop      (drop),
      .push_tag       (slot.start_rec.tag),
      .push_bank      (slot.start_rec.bank),
      .push_flags     (slot.start_rec.flags),
      .push_late_links(slot.start_rec.late_links),
      .push_lost      (queue_lost),
      .pop            (pop),
      .head_valid     (head_valid),
      .head_is_drop   (head_is_drop),
      .head_slot      (head_slot),
      .head_tag       (head_tag),
      .head_last_index(head_last_index),
      .head_bank      (head_bank),
      .head_flags     (head_flags),
      .head_late_links(head_late_links),
      .empty          (queue_empty)
  );

  // Head event is complete once every candidate has retired
  assign slot_complete = done_q[cur_slot] && (retired_q[cur_slot] == cand_count_q[cur_slot]);

  otf_egress_emit #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_emit (
      .clk             (clk),
      .rst_n           (rst_n),
      .head_valid      (head_valid),
      .head_is_drop    (head_is_drop),
      .head_slot       (head_slot),
      .head_tag        (head_tag),
      .head_last_index (head_last_index),
      .head_bank       (head_bank),
      .head_flags      (head_flags),
      .head_late_links (head_late_links),
      .slot_complete   (slot_complete),
      .slot_accepted   (bitmap_q[cur_slot]),
      .slot_rec        (rec_q[cur_slot]),
      .slot_cand_count (cand_count_q[cur_slot]),
      .slot_track_count(accepted_q[cur_slot]),
      .slot_done_flags (done_flags_q[cur_slot]),
      .trailer_lost    (drop_lost_q && report_drop),
      .can_issue       (can_issue),
      .pop             (pop),
      .pop_slot        (pop_slot),
      .cur_slot        (cur_slot),
      .rd_en           (rd_en),
      .rd_slot         (rd_slot),
      .rd_cand         (rd_cand),
      .issue_q         (issue_q),
      .issue_trailer_q (issue_trailer_q),
      .issue_slot_q    (issue_slot_q),
      .issue_bank_q    (issue_bank_q),
      .trailer_q       (trailer_q),
      .busy            (emit_busy)
  );

  // Pick the track word or the trailer
  assign issue_word = issue_trailer_q ? trailer_q : region_rdata[issue_slot_q];

  // Carry the bank beside each word, with no held word
  /* verilator lint_off PINCONNECTEMPTY */
  otf_out_fifo #(
      .DEPTH(OutFifoDepth)
  ) u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (issue_q),
      .in_word    (issue_word),
      .in_side    (issue_bank_q),
      .room       (can_issue),
      .held_valid (1'b0),
      .held_word  ('0),
      .held_side  (1'b0),
      .held_leaves(),
      .out_valid  (out.valid),
      .out_word   (out.word),
      .out_side   (out.bank),
      .out_ready  (out.ready),
      .empty      (out_empty)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Mark the cycle after a sent trailer leaves
  assign out_trailer = trailer_word_t'(out.word);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_out_q <= 1'b0;
    end else begin
      sent_out_q <= out.valid && out.ready && out_trailer.is_trailer && !out_trailer.flags[FlagDropped];
    end
  end

  // Report each drop in a cycle free of sent trailers
  // A drop waits for a cycle after which no sent trailer left, and the slot port stays closed until it has
  // gone. The egress proofs rely on every drop being reported before the next start.
  assign report_drop = drop_pending_q && !sent_out_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_pending_q <= 1'b0;
    end else if (drop) begin
      drop_pending_q <= 1'b1;
    end else if (report_drop) begin
      drop_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (drop) begin
      drop_bank_q <= slot.start_rec.bank;
      drop_lost_q <= queue_lost;
    end
  end

  always_comb begin
    stat = '0;
    stat.event_drop = report_drop;
    stat.event_drop_bank = drop_bank_q;
    stat.trailer_lost = report_drop && drop_lost_q;
  end

  assign idle = !(|in_use_q) && queue_empty && !emit_busy && !issue_q && out_empty && !ret_valid_q &&
      !drop_pending_q;

endmodule
