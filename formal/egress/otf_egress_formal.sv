// Egress formal harness

module otf_egress_formal
  import otf_pkg::*;
#(
    parameter int unsigned NUM_SLOTS  = 8,
    parameter int unsigned CAND_LIMIT = 3
) (
    input logic clk,
    input logic rst_n,

    input logic                        start_valid,
    input event_rec_t                  start_rec,
    input logic                        done_valid,
    input logic       [     SlotW-1:0] done_slot,
    input logic       [CandCountW-1:0] done_count,
    input logic       [   EvFlagW-1:0] done_flags,
    input logic                        ret_valid,
    input retire_t                     ret,
    input logic                        out_tready,
    input logic                        watch_pick
);

  localparam logic [EvFlagW-1:0] DoneFlags = EvFlagW'((1 << FlagBinFull) | (1 << FlagCandCap));

  otf_slot_if slot_if ();
  otf_retire_if retire_if ();
  logic [OutW-1:0] out_tdata;
  logic out_tvalid;
  logic out_tlast;
  stat_t stat;
  logic idle;

  logic started_q;
  logic [TagW-1:0] next_tag_q;
  logic [NUM_SLOTS-1:0] live_q;
  logic [NUM_SLOTS-1:0] done_given_q;
  logic [NUM_SLOTS-1:0][CandCountW-1:0] count_q;
  logic [NUM_SLOTS-1:0][CAND_LIMIT-1:0] retired_ids_q;

  logic start_wait_q;
  event_rec_t start_rec_q;
  logic done_wait_q;
  logic [SlotW-1:0] done_slot_q;
  logic [CandCountW-1:0] done_count_q;
  logic [EvFlagW-1:0] done_flags_q;
  logic ret_wait_q;
  retire_t ret_q;

  logic start;
  logic grant;
  logic done;
  logic retire;

  assign slot_if.start_valid = start_valid;
  assign slot_if.start_rec = start_rec;
  assign slot_if.done_valid = done_valid;
  assign slot_if.done_slot = done_slot;
  assign slot_if.done_count = done_count;
  assign slot_if.done_flags = done_flags;
  assign retire_if.valid = ret_valid;
  assign retire_if.ret = ret;

  otf_egress #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot      (slot_if),
      .ret       (retire_if),
      .out_tdata (out_tdata),
      .out_tvalid(out_tvalid),
      .out_tlast (out_tlast),
      .out_tready(out_tready),
      .stat      (stat),
      .idle      (idle)
  );

  assign start  = start_valid && slot_if.start_ready;
  assign grant  = start && !slot_if.start_drop;
  assign done   = done_valid && slot_if.done_ready;
  assign retire = ret_valid && retire_if.ready;

  // Reset in the first cycle only
  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assume property (@(posedge clk) started_q || !rst_n);
  assume property (@(posedge clk) !started_q || rst_n);

  // Track what the scan and select have told each slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_tag_q <= '0;
      live_q <= '0;
      done_given_q <= '0;
    end else begin
      if (start) next_tag_q <= start_rec.tag + 1'b1;
      if (grant) begin
        live_q[slot_if.start_slot] <= 1'b1;
        done_given_q[slot_if.start_slot] <= 1'b0;
      end
      if (done) done_given_q[done_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (done) count_q[done_slot] <= done_count;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      if (grant && (slot_if.start_slot == SlotW'(s))) begin
        retired_ids_q[s] <= '0;
      end else if (retire && (ret.slot == SlotW'(s))) begin
        retired_ids_q[s][ret.cand] <= 1'b1;
      end
    end
  end

  // Requests seen waiting
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_wait_q <= 1'b0;
      done_wait_q  <= 1'b0;
      ret_wait_q   <= 1'b0;
    end else begin
      start_wait_q <= start_valid && !slot_if.start_ready;
      done_wait_q  <= done_valid && !slot_if.done_ready;
      ret_wait_q   <= ret_valid && !retire_if.ready;
    end
  end

  always_ff @(posedge clk) begin
    start_rec_q  <= start_rec;
    done_slot_q  <= done_slot;
    done_count_q <= done_count;
    done_flags_q <= done_flags;
    ret_q        <= ret;
  end

  // Requests hold until taken
  assume property (@(posedge clk) !start_wait_q || (start_valid && (start_rec == start_rec_q)));
  assume property (@(posedge clk) !done_wait_q ||
      (done_valid && (done_slot == done_slot_q) && (done_count == done_count_q) && (done_flags == done_flags_q)));
  assume property (@(posedge clk) !ret_wait_q || (ret_valid && (ret == ret_q)));

  // Tags rise by one or two, ingress flags only
  assume property (@(posedge clk) !start_valid ||
      (start_rec.tag == next_tag_q) || (start_rec.tag == next_tag_q + 1'b1));
  assume property (@(posedge clk) !start_valid ||
      (!start_rec.flags[FlagDropped] && !start_rec.flags[FlagTrailerLost] &&
       !start_rec.flags[FlagBinFull] && !start_rec.flags[FlagCandCap]));

  // One done per granted event, counting every candidate retired so far
  assume property (@(posedge clk) !done_valid ||
      (live_q[done_slot] && !done_given_q[done_slot] && (done_count <= CandCountW'(CAND_LIMIT)) &&
       ((CandCountW'(retired_ids_q[done_slot]) >> done_count) == '0) && ((done_flags & ~DoneFlags) == '0)));
  assume property (@(posedge clk) !(done_valid && ret_valid && (ret.slot == done_slot)) ||
      (CandCountW'(ret.cand) < done_count));

  // One retirement per candidate, in any order, accepted words of the track format
  assume property (@(posedge clk) !ret_valid ||
      (live_q[ret.slot] && (ret.cand < CandIdW'(CAND_LIMIT)) && !retired_ids_q[ret.slot][ret.cand] &&
       (!done_given_q[ret.slot] || (CandCountW'(ret.cand) < count_q[ret.slot]))));
  assume property (@(posedge clk) !ret_valid || !ret.accept ||
      (!ret.word[OutW-1] && (ret.word[OutW-2-:CandIdW] == ret.cand)));

  // Trailer order of a watched event
  trailer_word_t out_trailer;

  assign out_trailer = trailer_word_t'(out_tdata);

  otf_egress_order u_order (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .start_tag  (start_rec.tag),
      .lost       (stat.event_drop && stat.trailer_lost),
      .trailer_out(out_tvalid && out_tready && out_tlast),
      .trailer_tag(out_trailer.tag),
      .watch_pick (watch_pick)
  );

  // Strengthening invariants for the induction
  // The trailers still due are the output register, the output FIFO, the issue stage and the order queue, in
  // that order, where a drop record stands for one trailer per event. Each part is summed over its physical
  // places with their rank from the read pointer, so that a pop leaves the other places and their order alone.
  // The emit states are numbered as in otf_egress_emit: Idle 0, Load 1, Seek 2, Tracks 3, Trailer 4, Drop 5.
  localparam int unsigned QueueDepth = 2 * NUM_SLOTS + 1;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned Segments = 2 + OutDepth + QueueDepth;
  localparam int unsigned CountW = 12;

  logic [2:0] emit_state;
  logic [Segments-1:0][CountW-1:0] seg_len;
  logic [Segments-1:0][TagW-1:0] seg_tag;
  logic [Segments-1:0][1:0] seg_part;
  logic [Segments-1:0][QueuePtrW-1:0] seg_rank;
  logic [Segments-1:0][CountW-1:0] seg_base;
  logic [CountW-1:0] due_total;
  logic [TagW-1:0] due_tag;
  logic [QueueDepth-1:0] queue_valid;
  logic [QueueDepth-1:0][QueuePtrW-1:0] queue_ptr;
  logic [NUM_SLOTS-1:0][QueuePtrW:0] slot_entries;
  logic [QueuePtrW:0] drop_entries;
  logic queue_ok;
  logic records_ok;

  assign emit_state = u_dut.u_emit.state_q;

  always_comb begin
    trailer_word_t word;

    // Output register, output FIFO and issue stage
    word = trailer_word_t'(out_tdata);
    seg_len[0] = CountW'(out_tvalid && out_tlast);
    seg_tag[0] = word.tag;
    seg_part[0] = 2'd0;
    seg_rank[0] = '0;
    for (int unsigned j = 0; j < OutDepth; j++) begin
      logic [1:0] rank;
      rank = 2'(2'(j) - u_dut.u_out.rd_ptr_q);
      word = trailer_word_t'(u_dut.u_out.fifo_q[j]);
      seg_len[1+j] = CountW'((3'(rank) < u_dut.u_out.count_q) && word.is_trailer);
      seg_tag[1+j] = word.tag;
      seg_part[1+j] = 2'd1;
      seg_rank[1+j] = QueuePtrW'(rank);
    end
    word = trailer_word_t'(u_dut.u_emit.trailer_q);
    seg_len[1+OutDepth] = CountW'(u_dut.issue_q && u_dut.issue_trailer_q);
    seg_tag[1+OutDepth] = word.tag;
    seg_part[1+OutDepth] = 2'd2;
    seg_rank[1+OutDepth] = '0;

    // Order queue by place, the head of a drop record less the trailers already issued
    slot_entries = '0;
    drop_entries = '0;
    records_ok = 1'b1;
    for (int unsigned k = 0; k < QueueDepth; k++) begin
      int unsigned p;
      p = int'(u_dut.u_queue.rd_ptr_q) + k;
      if (p >= QueueDepth) p = p - QueueDepth;
      queue_ptr[k] = QueuePtrW'(p);
      queue_valid[k] = (QueuePtrW'(k) < u_dut.u_queue.count_q);
    end
    for (int unsigned p = 0; p < QueueDepth; p++) begin
      logic [QueuePtrW:0] rank;
      logic live;
      rank = (QueuePtrW + 1)'(p + QueueDepth) - (QueuePtrW + 1)'(u_dut.u_queue.rd_ptr_q);
      if (rank >= (QueuePtrW + 1)'(QueueDepth)) rank = rank - (QueuePtrW + 1)'(QueueDepth);
      live = (rank < u_dut.u_queue.count_q);
      seg_part[2+OutDepth+p] = 2'd3;
      seg_rank[2+OutDepth+p] = QueuePtrW'(rank);
      seg_len[2+OutDepth+p] = '0;
      seg_tag[2+OutDepth+p] = u_dut.u_queue.entry_q[p].tag;
      if (live) begin
        if (u_dut.u_queue.entry_q[p].is_drop) begin
          drop_entries = drop_entries + 1'b1;
          seg_len[2+OutDepth+p] = CountW'(u_dut.u_queue.entry_q[p].last_index) + 1'b1;
          if ((rank == '0) && (emit_state == 3'd5)) begin
            seg_len[2+OutDepth+p] = seg_len[2+OutDepth+p] - CountW'(u_dut.u_emit.index_q);
            seg_tag[2+OutDepth+p] = u_dut.u_queue.entry_q[p].tag + u_dut.u_emit.index_q;
          end
        end else begin
          seg_len[2+OutDepth+p] = CountW'(1);
          slot_entries[u_dut.u_queue.entry_q[p].slot] = slot_entries[u_dut.u_queue.entry_q[p].slot] + 1'b1;
          if (u_dut.rec_q[u_dut.u_queue.entry_q[p].slot].tag != u_dut.u_queue.entry_q[p].tag) records_ok = 1'b0;
        end
      end
    end

    // Trailers ahead of each place, the total, and the tag at the watched position
    due_total = '0;
    due_tag = '0;
    for (int unsigned k = 0; k < Segments; k++) begin
      seg_base[k] = '0;
      for (int unsigned m = 0; m < Segments; m++) begin
        if ((seg_part[m] < seg_part[k]) || ((seg_part[m] == seg_part[k]) && (seg_rank[m] < seg_rank[k]))) begin
          seg_base[k] = seg_base[k] + seg_len[m];
        end
      end
      if ((u_order.ahead_q >= seg_base[k]) && (u_order.ahead_q - seg_base[k] < seg_len[k])) begin
        due_tag = seg_tag[k] + TagW'(u_order.ahead_q - seg_base[k]);
      end
      due_total = due_total + seg_len[k];
    end
  end

  // Trailers due agree with the events started, less a lost trailer not yet reported
  a_lemma_pending :
  assert property (@(posedge clk) !rst_n
      || (u_order.pending_q == due_total + CountW'(u_dut.drop_pending_q && u_dut.drop_lost_q)));

  // The watched event is the newest one until the next start, and it is due at its position
  a_lemma_newest :
  assert property (@(posedge clk) !rst_n || !(u_order.watching_q && u_order.newest_q)
      || (u_order.ahead_q + 1'b1 == u_order.pending_q));

  a_lemma_watch :
  assert property (@(posedge clk) !rst_n || !u_order.watching_q
      || (u_order.newest_q && u_dut.drop_pending_q && u_dut.drop_lost_q)
      || ((u_order.ahead_q < due_total) && (due_tag == u_order.watch_tag_q)));

  // Queue pointers, counts and records
  assign queue_ok = (u_dut.u_queue.count_q <= (QueuePtrW + 1)'(QueueDepth))
      && (u_dut.u_queue.rd_ptr_q < QueuePtrW'(QueueDepth)) && (u_dut.u_queue.wr_ptr_q < QueuePtrW'(QueueDepth))
      && ((u_dut.u_queue.count_q == (QueuePtrW + 1)'(QueueDepth)) ? (u_dut.u_queue.wr_ptr_q == u_dut.u_queue.rd_ptr_q)
          : (u_dut.u_queue.wr_ptr_q == queue_ptr[u_dut.u_queue.count_q]))
      && (drop_entries == (QueuePtrW + 1)'(u_dut.u_queue.drop_count_q))
      && (u_dut.u_queue.drop_count_q <= NUM_SLOTS + 1);

  a_lemma_queue :
  assert property (@(posedge clk) !rst_n || (queue_ok && records_ok));

  // Every slot in use has exactly one event in the queue
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_lemma
    a_lemma_slot :
    assert property (@(posedge clk) !rst_n || (slot_entries[s] == (QueuePtrW + 1)'(u_dut.in_use_q[s])));
  end

  // An open tail record is the newest entry, has room for one more event, and its next tag follows its last one
  logic [QueuePtrW-1:0] tail_ptr;
  logic tail_is_drop;
  logic [TagW-1:0] tail_tag;
  logic [TagW-1:0] tail_last_index;
  logic tail_bank;

  always_comb begin
    tail_ptr = u_dut.u_queue.tail_ptr_q;
    tail_is_drop = u_dut.u_queue.entry_q[tail_ptr].is_drop;
    tail_tag = u_dut.u_queue.entry_q[tail_ptr].tag;
    tail_last_index = u_dut.u_queue.entry_q[tail_ptr].last_index;
    tail_bank = u_dut.u_queue.entry_q[tail_ptr].bank;
  end

  a_lemma_tail :
  assert property (@(posedge clk) !rst_n || !u_dut.u_queue.tail_open_q || (u_dut.u_queue.count_q == '0)
      || ((tail_ptr == queue_ptr[u_dut.u_queue.count_q - 1'b1]) && tail_is_drop && (tail_last_index != '1)
          && (u_dut.u_queue.tail_next_tag_q == tail_tag + tail_last_index + 1'b1)
          && (u_dut.u_queue.tail_bank_q == tail_bank)));

  // The emitter's copy is the queue head
  logic [QueuePtrW-1:0] head_ptr;
  logic head_is_drop;
  logic [SlotW-1:0] head_slot;
  logic [TagW-1:0] head_tag;
  logic [TagW-1:0] head_last_index;

  always_comb begin
    head_ptr = u_dut.u_queue.rd_ptr_q;
    head_is_drop = u_dut.u_queue.entry_q[head_ptr].is_drop;
    head_slot = u_dut.u_queue.entry_q[head_ptr].slot;
    head_tag = u_dut.u_queue.entry_q[head_ptr].tag;
    head_last_index = u_dut.u_queue.entry_q[head_ptr].last_index;
  end

  a_lemma_emit :
  assert property (@(posedge clk) !rst_n || (emit_state <= 3'd5) && ((emit_state == 3'd0)
      || ((u_dut.u_queue.count_q != '0) && (u_dut.u_emit.is_drop_q == head_is_drop)
          && (u_dut.u_emit.slot_q == head_slot) && (u_dut.u_emit.tag_q == head_tag)
          && (u_dut.u_emit.last_index_q == head_last_index))));

  a_lemma_emit_kind :
  assert property (@(posedge clk) !rst_n
      || (((emit_state != 3'd2) && (emit_state != 3'd3) && (emit_state != 3'd4)) || !u_dut.u_emit.is_drop_q)
      && ((emit_state != 3'd5) || (u_dut.u_emit.is_drop_q && (u_dut.u_emit.index_q <= u_dut.u_emit.last_index_q)))
      && ((emit_state == 3'd0) || (emit_state == 3'd5) || (u_dut.u_emit.index_q == '0)));

  // Output FIFO and issue stage
  a_lemma_out :
  assert property (@(posedge clk) !rst_n || ((4'(u_dut.u_out.count_q) + 4'(u_dut.issue_q) <= 4'(OutDepth))
      && (u_dut.u_out.wr_ptr_q == 2'(u_dut.u_out.rd_ptr_q + u_dut.u_out.count_q))
      && (!out_tvalid || (out_tlast == out_tdata[OutW-1]))
      && (!(u_dut.issue_q && u_dut.issue_trailer_q) || u_dut.u_emit.trailer_q[OutW-1])));

  // Track words never look like trailers: only accepted candidates below CAND_LIMIT are read, and their stored
  // words have the top bit clear
  logic [NUM_SLOTS-1:0] stored_ok;
  logic emit_bits_ok;
  logic track_read_ok;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_stored
    always_comb begin
      stored_ok[s] = !u_dut.in_use_q[s] || ((u_dut.bitmap_q[s] >> CAND_LIMIT) == '0);
      for (int unsigned c = 0; c < CAND_LIMIT; c++) begin
        if (u_dut.in_use_q[s] && u_dut.bitmap_q[s][c] && u_dut.g_slot[s].u_region.mem[c][OutW-1]) begin
          stored_ok[s] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    emit_bits_ok = 1'b1;
    if ((emit_state == 3'd2) || (emit_state == 3'd3)) begin
      if ((u_dut.u_emit.bits_q & ~u_dut.bitmap_q[u_dut.u_emit.slot_q]) != '0) emit_bits_ok = 1'b0;
      if ((u_dut.u_emit.groups_q >> 1) != '0) emit_bits_ok = 1'b0;
      if (u_dut.u_emit.groups_q[0] && (u_dut.u_emit.bits_q[0] == '0)) emit_bits_ok = 1'b0;
    end
    if (emit_state == 3'd3) begin
      if ((u_dut.u_emit.group_q != '0) || (u_dut.u_emit.word_q == '0)) emit_bits_ok = 1'b0;
      if ((u_dut.u_emit.word_q & ~u_dut.u_emit.bits_q[0]) != '0) emit_bits_ok = 1'b0;
    end
    track_read_ok = !(u_dut.issue_q && !u_dut.issue_trailer_q)
        || !u_dut.region_rdata[u_dut.u_emit.issue_slot_q][OutW-1];
  end

  a_lemma_track :
  assert property (@(posedge clk) !rst_n || ((&stored_ok) && emit_bits_ok && track_read_ok
      && (!u_dut.ret_valid_q || ((u_dut.ret_q.cand < CandIdW'(CAND_LIMIT))
          && (!u_dut.ret_q.accept || !u_dut.ret_q.word[OutW-1])))));

endmodule
