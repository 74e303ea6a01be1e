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
    input logic                        out_ready,
    input logic                        watch_pick
);

  localparam logic [EvFlagW-1:0] DoneFlags = EvFlagW'((1 << FlagBinFull) | (1 << FlagCandCap));

  otf_slot_if slot_if ();
  otf_retire_if retire_if ();
  otf_word_if word_if ();
  logic [OutW-1:0] out_word;
  logic out_valid;
  logic out_last;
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
  assign word_if.ready = out_ready;
  assign out_word = word_if.word;
  assign out_valid = word_if.valid;
  assign out_last = word_if.word[OutW-1];

  otf_egress #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot_if),
      .ret  (retire_if),
      .out  (word_if),
      .stat (stat),
      .idle (idle)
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
  // Size the counts so that one trailer in each output place and a full drop record in every queue place
  // still fit, plus one lost trailer. The places alone then bound the numbers, whatever the queue holds.
  localparam int unsigned OutDepth = 4;
  localparam int unsigned QueueDepth = 2 * NUM_SLOTS + 1;
  localparam int unsigned MaxDue = 2 + OutDepth + QueueDepth * (1 << TagW);
  localparam int unsigned CountW = $clog2(MaxDue + 2);

  trailer_word_t out_trailer;

  if ($bits(trailer_word_t) != OutW) begin : g_trailer_width
    $fatal(1, "otf_egress_formal: the trailer word must fill the output word");
  end

  assign out_trailer = trailer_word_t'(out_word);

  otf_egress_order #(
      .COUNT_W(CountW)
  ) u_order (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .start_tag  (start_rec.tag),
      .lost       (stat.event_drop && stat.trailer_lost),
      .trailer_out(out_valid && out_ready && out_last),
      .trailer_tag(out_trailer.tag),
      .watch_pick (watch_pick)
  );

  // Strengthening invariants for the induction
  // The emit states are numbered as in otf_egress_emit: Idle 0, Load 1, Seek 2, Tracks 3, Trailer 4, Drop 5.
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned SpanW = CountW + 1;

  logic [2:0] emit_state;
  logic [QueueDepth-1:0][QueuePtrW-1:0] queue_ptr;
  logic [NUM_SLOTS-1:0][QueuePtrW:0] slot_entries;
  logic [QueuePtrW:0] drop_entries;
  logic queue_ok;
  logic records_ok;

  assign emit_state = u_dut.u_emit.state_q;

  // Queue places by rank, slot events per slot and drop records
  always_comb begin
    slot_entries = '0;
    drop_entries = '0;
    records_ok   = 1'b1;
    for (int unsigned k = 0; k < QueueDepth; k++) begin
      int unsigned p;
      p = int'(u_dut.u_queue.rd_ptr) + k;
      if (p >= QueueDepth) p = p - QueueDepth;
      queue_ptr[k] = QueuePtrW'(p);
    end
    for (int unsigned p = 0; p < QueueDepth; p++) begin
      logic [QueuePtrW:0] rank;
      rank = (QueuePtrW + 1)'(p + QueueDepth) - (QueuePtrW + 1)'(u_dut.u_queue.rd_ptr);
      if (rank >= (QueuePtrW + 1)'(QueueDepth)) rank = rank - (QueuePtrW + 1)'(QueueDepth);
      if (rank < u_dut.u_queue.count) begin
        if (u_dut.u_queue.entry_q[p].is_drop) begin
          drop_entries = drop_entries + 1'b1;
        end else begin
          slot_entries[u_dut.u_queue.entry_q[p].slot] = slot_entries[u_dut.u_queue.entry_q[p].slot] + 1'b1;
          if (u_dut.rec_q[u_dut.u_queue.entry_q[p].slot].tag != u_dut.u_queue.entry_q[p].tag) records_ok = 1'b0;
        end
      end
    end
  end

  // Sequence numbers of the trailers
  // Every event that is not lost takes the next number at its start. Each place that can hold a trailer keeps
  // the number of the next trailer at or after it and moves it with the word, so that the order of the
  // trailers becomes a relation between neighbouring places instead of a sum over the whole unit.
  logic [CountW-1:0] seq_next_q;
  logic [CountW-1:0] seq_out_q;
  logic [CountW-1:0] seq_reg_q;
  logic [CountW-1:0] seq_issue_q;
  logic [OutDepth-1:0][CountW-1:0] seq_fifo_q;
  logic [QueueDepth-1:0][CountW-1:0] seq_entry_q;
  logic [CountW-1:0] seq_head;

  assign seq_head = seq_entry_q[u_dut.u_queue.rd_ptr]
      + ((emit_state == 3'd5) ? CountW'(u_dut.u_emit.index_q) : CountW'(0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_next_q <= '0;
      seq_out_q  <= '0;
    end else begin
      if (start && !u_dut.queue_lost) seq_next_q <= seq_next_q + 1'b1;
      if (out_valid && out_ready && out_last) seq_out_q <= seq_out_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (u_dut.u_queue.push) seq_entry_q[u_dut.u_queue.wr_ptr] <= seq_next_q;
    if (u_dut.u_emit.issue_track || u_dut.u_emit.issue_trailer) seq_issue_q <= seq_head;
    if (u_dut.issue_q) seq_fifo_q[u_dut.u_out.wr_ptr] <= seq_issue_q;
    if (u_dut.u_out.load) seq_reg_q <= seq_fifo_q[u_dut.u_out.rd_ptr];
  end

  // Places by rank, and the length of each queue entry, its trailers not yet issued and their first tag
  logic [OutDepth-1:0] fifo_live;
  logic [OutDepth-1:0] fifo_first;
  logic [OutDepth-1:0] fifo_last;
  logic [QueueDepth-1:0] entry_live;
  logic [QueueDepth-1:0] entry_first;
  logic [QueueDepth-1:0] entry_last;
  logic [QueueDepth-1:0][CountW-1:0] entry_len;
  logic [QueueDepth-1:0][CountW-1:0] entry_left;
  logic [QueueDepth-1:0][TagW-1:0] entry_tag;
  logic [CountW-1:0] end_off;
  logic [CountW-1:0] watch_seq;

  always_comb begin
    for (int unsigned j = 0; j < OutDepth; j++) begin
      logic [1:0] rank;
      rank = 2'(j) - u_dut.u_out.rd_ptr;
      fifo_live[j] = (3'(rank) < u_dut.u_out.count);
      fifo_first[j] = (rank == '0);
      fifo_last[j] = (3'(rank) + 3'd1 == u_dut.u_out.count);
    end
    for (int unsigned p = 0; p < QueueDepth; p++) begin
      logic [QueuePtrW:0] rank;
      rank = (QueuePtrW + 1)'(p + QueueDepth) - (QueuePtrW + 1)'(u_dut.u_queue.rd_ptr);
      if (rank >= (QueuePtrW + 1)'(QueueDepth)) rank = rank - (QueuePtrW + 1)'(QueueDepth);
      entry_live[p] = (rank < u_dut.u_queue.count);
      entry_first[p] = (rank == '0);
      entry_last[p] = (rank + 1'b1 == u_dut.u_queue.count);
      entry_len[p] = u_dut.u_queue.entry_q[p].is_drop ? CountW'(u_dut.u_queue.entry_q[p].last_index) + 1'b1
          : CountW'(1);
      entry_left[p] = entry_len[p];
      entry_tag[p] = u_dut.u_queue.entry_q[p].tag;
      if (entry_first[p] && (emit_state == 3'd5)) begin
        entry_left[p] = entry_len[p] - CountW'(u_dut.u_emit.index_q);
        entry_tag[p]  = entry_tag[p] + u_dut.u_emit.index_q;
      end
    end
    end_off   = seq_next_q - seq_out_q;
    watch_seq = seq_out_q + u_order.ahead_q;
  end

  // Each place in use starts where the one before it ends, and the last one ends at the next number
  // The links are written between physical neighbours, so that no number is selected by a pointer.
  logic seq_ok;

  always_comb begin
    logic [CountW-1:0] after_out;
    logic [CountW-1:0] after_fifo;
    logic [CountW-1:0] after_issue;
    logic [CountW-1:0] after_queue;

    seq_ok = 1'b1;
    after_out = seq_out_q + CountW'(out_valid && out_last);
    if (out_valid && (seq_reg_q != seq_out_q)) seq_ok = 1'b0;

    after_fifo = after_out;
    for (int unsigned j = 0; j < OutDepth; j++) begin
      logic [1:0] prev;
      prev = 2'(j) - 2'd1;
      if (fifo_live[j]) begin
        if (fifo_first[j]) begin
          if (seq_fifo_q[j] != after_out) seq_ok = 1'b0;
        end else if (seq_fifo_q[j] != seq_fifo_q[prev] + CountW'(u_dut.u_out.fifo_q[prev][OutW-1])) begin
          seq_ok = 1'b0;
        end
        if (fifo_last[j]) after_fifo = seq_fifo_q[j] + CountW'(u_dut.u_out.fifo_q[j][OutW-1]);
      end
    end

    after_issue = after_fifo;
    if (u_dut.issue_q) begin
      if (seq_issue_q != after_fifo) seq_ok = 1'b0;
      after_issue = seq_issue_q + CountW'(u_dut.issue_trailer_q);
    end

    after_queue = after_issue;
    for (int unsigned p = 0; p < QueueDepth; p++) begin
      int unsigned prev;
      prev = (p == 0) ? QueueDepth - 1 : p - 1;
      if (entry_live[p]) begin
        if (entry_first[p]) begin
          if (seq_head != after_issue) seq_ok = 1'b0;
        end else if (seq_entry_q[p] != seq_entry_q[prev] + entry_len[prev]) begin
          seq_ok = 1'b0;
        end
        if (entry_last[p]) after_queue = seq_entry_q[p] + entry_len[p];
      end
    end
    if (seq_next_q != after_queue) seq_ok = 1'b0;
  end

  // No place reaches past the next number
  logic span_ok;

  always_comb begin
    span_ok = 1'b1;
    if (out_valid && ({1'b0, seq_reg_q - seq_out_q} + SpanW'(out_last) > {1'b0, end_off})) span_ok = 1'b0;
    for (int unsigned j = 0; j < OutDepth; j++) begin
      if (fifo_live[j]
          && ({1'b0, seq_fifo_q[j] - seq_out_q} + SpanW'(u_dut.u_out.fifo_q[j][OutW-1]) > {1'b0, end_off})) begin
        span_ok = 1'b0;
      end
    end
    if (u_dut.issue_q && ({1'b0, seq_issue_q - seq_out_q} + SpanW'(u_dut.issue_trailer_q) > {1'b0, end_off})) begin
      span_ok = 1'b0;
    end
    for (int unsigned p = 0; p < QueueDepth; p++) begin
      logic [CountW-1:0] first;
      first = entry_first[p] ? seq_head : seq_entry_q[p];
      if (entry_live[p] && ({1'b0, first - seq_out_q} + {1'b0, entry_left[p]} > {1'b0, end_off})) span_ok = 1'b0;
    end
  end

  // The place that holds the watched number carries the watched tag
  logic watch_ok;

  always_comb begin
    trailer_word_t word;

    watch_ok = 1'b1;
    word = trailer_word_t'(out_word);
    if (out_valid && out_last && (seq_reg_q == watch_seq) && (word.tag != u_order.watch_tag_q)) watch_ok = 1'b0;
    for (int unsigned j = 0; j < OutDepth; j++) begin
      word = trailer_word_t'(u_dut.u_out.fifo_q[j]);
      if (fifo_live[j] && word.is_trailer && (seq_fifo_q[j] == watch_seq) && (word.tag != u_order.watch_tag_q)) begin
        watch_ok = 1'b0;
      end
    end
    word = trailer_word_t'(u_dut.u_emit.trailer_q);
    if (u_dut.issue_q && u_dut.issue_trailer_q && (seq_issue_q == watch_seq) && (word.tag != u_order.watch_tag_q)) begin
      watch_ok = 1'b0;
    end
    for (int unsigned p = 0; p < QueueDepth; p++) begin
      logic [CountW-1:0] offset;
      offset = watch_seq - seq_entry_q[p];
      if (entry_first[p]) offset = watch_seq - seq_head;
      if (entry_live[p] && (offset < entry_left[p]) && (entry_tag[p] + TagW'(offset) != u_order.watch_tag_q)) begin
        watch_ok = 1'b0;
      end
    end
  end

  a_lemma_seq :
  assert property (@(posedge clk) !rst_n || seq_ok);


  a_lemma_span :
  assert property (@(posedge clk) !rst_n || span_ok);


  // Events due agree with the numbers given, plus a lost trailer not yet reported
  a_lemma_pending :
  assert property (@(posedge clk) !rst_n
      || (u_order.pending_q == end_off + CountW'(u_dut.drop_pending_q && u_dut.drop_lost_q)));

  // The watched event is the newest one until the next start, and it is due at its position
  a_lemma_newest :
  assert property (@(posedge clk) !rst_n || !(u_order.watching_q && u_order.newest_q)
      || (u_order.ahead_q + 1'b1 == u_order.pending_q));

  a_lemma_watch :
  assert property (@(posedge clk) !rst_n || !u_order.watching_q || (watch_ok && ((u_order.ahead_q < end_off)
      || (u_order.newest_q && u_dut.drop_pending_q && u_dut.drop_lost_q))));

  // Queue pointers, counts and records
  assign queue_ok = (u_dut.u_queue.count <= (QueuePtrW + 1)'(QueueDepth))
      && (u_dut.u_queue.rd_ptr < QueuePtrW'(QueueDepth)) && (u_dut.u_queue.wr_ptr < QueuePtrW'(QueueDepth))
      && ((u_dut.u_queue.count == (QueuePtrW + 1)'(QueueDepth)) ? (u_dut.u_queue.wr_ptr == u_dut.u_queue.rd_ptr)
          : (u_dut.u_queue.wr_ptr == queue_ptr[u_dut.u_queue.count]))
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
  assert property (@(posedge clk) !rst_n || !u_dut.u_queue.tail_open_q || (u_dut.u_queue.count == '0)
      || ((tail_ptr == queue_ptr[u_dut.u_queue.count - 1'b1]) && tail_is_drop && (tail_last_index != '1)
          && (u_dut.u_queue.tail_next_tag_q == tail_tag + tail_last_index + 1'b1)
          && (u_dut.u_queue.tail_bank_q == tail_bank)));

  // The emitter's copy is the queue head
  logic [QueuePtrW-1:0] head_ptr;
  logic head_is_drop;
  logic [SlotW-1:0] head_slot;
  logic [TagW-1:0] head_tag;
  logic [TagW-1:0] head_last_index;

  always_comb begin
    head_ptr = u_dut.u_queue.rd_ptr;
    head_is_drop = u_dut.u_queue.entry_q[head_ptr].is_drop;
    head_slot = u_dut.u_queue.entry_q[head_ptr].slot;
    head_tag = u_dut.u_queue.entry_q[head_ptr].tag;
    head_last_index = u_dut.u_queue.entry_q[head_ptr].last_index;
  end

  a_lemma_emit :
  assert property (@(posedge clk) !rst_n || (emit_state <= 3'd5) && ((emit_state == 3'd0)
      || ((u_dut.u_queue.count != '0) && (u_dut.u_emit.is_drop_q == head_is_drop)
          && (u_dut.u_emit.slot_q == head_slot) && (u_dut.u_emit.tag_q == head_tag)
          && (u_dut.u_emit.last_index_q == head_last_index))));

  a_lemma_emit_kind :
  assert property (@(posedge clk) !rst_n
      || (((emit_state != 3'd2) && (emit_state != 3'd3) && (emit_state != 3'd4)) || !u_dut.u_emit.is_drop_q)
      && ((emit_state != 3'd5) || (u_dut.u_emit.is_drop_q && (u_dut.u_emit.index_q <= u_dut.u_emit.last_index_q)))
      && ((emit_state == 3'd0) || (emit_state == 3'd5) || (u_dut.u_emit.index_q == '0)));

  // Output FIFO and issue stage
  a_lemma_out :
  assert property (@(posedge clk) !rst_n || ((4'(u_dut.u_out.count) + 4'(u_dut.issue_q) <= 4'(OutDepth))
      && (u_dut.u_out.wr_ptr == 2'(u_dut.u_out.rd_ptr + u_dut.u_out.count))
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
