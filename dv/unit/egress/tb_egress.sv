// Egress unit testbench

module tb_egress;
  import otf_pkg::*;
  import otf_tb_verdict_pkg::*;

  localparam int unsigned Slots = 8;
  localparam int unsigned OutBuffer = 5;
  localparam int unsigned DropRecords = 9;
  localparam int unsigned MaxEvents = 512;
  localparam int unsigned MaxRecords = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  stat_t stat;
  logic idle;

  otf_slot_if slot_if ();
  otf_retire_if retire_if ();
  otf_word_if out_if ();

  otf_egress #(
      .NUM_SLOTS(Slots)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot_if),
      .ret  (retire_if),
      .out  (out_if),
      .stat (stat),
      .idle (idle)
  );

  initial out_if.ready = 1'b0;

  always #5 clk = !clk;

  // Events offered to egress
  event_rec_t ev_rec[MaxEvents];
  int ev_cands[MaxEvents];
  logic [MaxCands-1:0] ev_accept[MaxEvents];
  logic [127:0] ev_word[MaxEvents][MaxCands];
  logic [EvFlagW-1:0] ev_done_flags[MaxEvents];
  int ev_slot[MaxEvents];
  int ev_retired[MaxEvents];
  bit ev_done[MaxEvents];
  int num_events;

  // Reference model: ordered items, kind 0 = sent event, 1 = drop record
  int m_kind[$];
  int m_ref[$];
  int rec_first[MaxRecords];
  int rec_count[MaxRecords];
  bit rec_bank[MaxRecords];
  logic [EvFlagW-1:0] rec_flags[MaxRecords];
  logic [NumLinks-1:0] rec_late[MaxRecords];
  int num_records;
  int m_head_pos;
  int m_cap;
  int m_buffered;
  bit m_lost_pending;
  bit m_slot_used[Slots];
  logic [127:0] exp_q[$];
  bit exp_bank_q[$];

  // Stimulus queues
  int ret_event[$];
  int ret_cand[$];
  int done_event[$];
  int done_time[$];
  int cycle;
  int bp_percent;

  // Scoreboard
  int words_seen;
  int trailers_seen;
  int sent_seen;
  int exp_sent;
  int exp_drops;
  int exp_lost;
  int stat_drop;
  int stat_lost;
  bit exp_drop_bank[$];
  logic [127:0] last_data;
  bit last_bank;
  bit last_stalled;
  bit sent_last_cycle;

  function automatic logic [127:0] sent_trailer(input int e);
    trailer_word_t t;
    int tracks;
    tracks = 0;
    for (int c = 0; c < ev_cands[e]; c++) tracks += int'(ev_accept[e][c]);
    t = '0;
    t.is_trailer = 1'b1;
    t.tag = ev_rec[e].tag;
    t.track_count = CandCountW'(tracks);
    t.cand_count = CandCountW'(ev_cands[e]);
    t.hit_count = ev_rec[e].hit_count;
    t.bank = ev_rec[e].bank;
    t.flags = ev_rec[e].flags | ev_done_flags[e];
    t.late_links = ev_rec[e].late_links;
    return t;
  endfunction

  function automatic logic [127:0] drop_trailer(input int r, input int i);
    trailer_word_t t;
    t = '0;
    t.is_trailer = 1'b1;
    t.tag = TagW'(rec_first[r] + i);
    t.bank = rec_bank[r];
    t.flags = rec_flags[r];
    t.flags[FlagDropped] = 1'b1;
    t.late_links = rec_late[r];
    return t;
  endfunction

  // Push one expected word with its bank if the output pipeline has room
  function automatic bit model_push(input logic [127:0] word, input bit bank);
    trailer_word_t t;
    if (m_cap >= 0 && m_buffered >= m_cap) return 1'b0;
    t = trailer_word_t'(word);
    if (t.is_trailer && m_lost_pending) begin
      t.flags[FlagTrailerLost] = 1'b1;
      m_lost_pending = 1'b0;
    end
    exp_q.push_back(t);
    exp_bank_q.push_back(bank);
    m_buffered++;
    return 1'b1;
  endfunction

  // Issue everything the head allows
  function automatic void model_settle();
    forever begin
      int e;
      int pos;
      if (m_kind.size() == 0) return;
      if (m_kind[0] == 0) begin
        e = m_ref[0];
        if (!ev_done[e] || ev_retired[e] != ev_cands[e]) return;
        pos = 0;
        for (int c = 0; c < ev_cands[e]; c++) begin
          if (ev_accept[e][c]) begin
            if (pos >= m_head_pos) begin
              if (!model_push(ev_word[e][c], ev_rec[e].bank)) return;
              m_head_pos++;
            end
            pos++;
          end
        end
        if (!model_push(sent_trailer(e), ev_rec[e].bank)) return;
        m_slot_used[ev_slot[e]] = 1'b0;
      end else begin
        for (int i = m_head_pos; i < rec_count[m_ref[0]]; i++) begin
          if (!model_push(drop_trailer(m_ref[0], i), rec_bank[m_ref[0]])) return;
          m_head_pos++;
        end
      end
      void'(m_kind.pop_front());
      void'(m_ref.pop_front());
      m_head_pos = 0;
    end
  endfunction

  function automatic int model_slots_used();
    int n = 0;
    for (int s = 0; s < Slots; s++) n += int'(m_slot_used[s]);
    return n;
  endfunction

  function automatic int model_records();
    int n = 0;
    foreach (m_kind[i]) n += m_kind[i];
    return n;
  endfunction

  // Record a dropped event as the model sees it
  function automatic void model_drop(input int e);
    int last;
    int r;
    bit extend;
    last = m_kind.size() - 1;
    extend = 1'b0;
    if (last >= 0 && m_kind[last] == 1) begin
      r = m_ref[last];
      extend = (int'(ev_rec[e].tag) == ((rec_first[r] + rec_count[r]) % 256)) &&
          (rec_bank[r] == ev_rec[e].bank) && (rec_count[r] < 256);
    end
    exp_drops++;
    exp_drop_bank.push_back(ev_rec[e].bank);
    if (extend) begin
      rec_count[r]++;
      rec_flags[r] |= ev_rec[e].flags;
      rec_late[r] |= ev_rec[e].late_links;
    end else if (model_records() < DropRecords) begin
      r = num_records++;
      rec_first[r] = ev_rec[e].tag;
      rec_count[r] = 1;
      rec_bank[r] = ev_rec[e].bank;
      rec_flags[r] = ev_rec[e].flags;
      rec_late[r] = ev_rec[e].late_links;
      m_kind.push_back(1);
      m_ref.push_back(r);
    end else begin
      exp_lost++;
      m_lost_pending = 1'b1;
    end
  endfunction

  // Create an event with random contents
  function automatic int new_event(input int tag, input bit bank, input int cands, input int accept_pct);
    int e = num_events++;
    ev_rec[e] = '0;
    ev_rec[e].tag = TagW'(tag);
    ev_rec[e].bank = bank;
    ev_rec[e].flags = EvFlagW'($urandom_range(0, 255));
    ev_rec[e].late_links = NumLinks'($urandom);
    ev_rec[e].hit_count = HitCountW'($urandom_range(0, 2048));
    ev_rec[e].hbuf = 1'($urandom);
    ev_cands[e] = cands;
    ev_accept[e] = '0;
    ev_done_flags[e] = '0;
    ev_done_flags[e][FlagBinFull] = 1'($urandom);
    ev_done_flags[e][FlagCandCap] = (cands == 128);
    for (int c = 0; c < cands; c++) begin
      track_word_t w;
      ev_accept[e][c] = ($urandom_range(0, 99) < accept_pct);
      w = track_word_t'({$urandom, $urandom, $urandom, $urandom});
      w.is_trailer = 1'b0;
      w.cand = CandIdW'(c);
      ev_word[e][c] = w;
    end
    ev_retired[e] = 0;
    ev_done[e] = 1'b0;
    ev_slot[e] = -1;
    return e;
  endfunction

  // Offer an event at the slot port and follow the outcome
  task automatic start_event(input int e, input bit check_slot);
    int expect_slot;
    bit expect_drop;
    #1;
    slot_if.start_valid = 1'b1;
    slot_if.start_rec = ev_rec[e];
    do @(posedge clk); while (!slot_if.start_ready);
    expect_drop = (model_slots_used() == Slots);
    expect_slot = -1;
    for (int s = Slots - 1; s >= 0; s--) if (!m_slot_used[s]) expect_slot = s;
    if (slot_if.start_drop !== expect_drop) fail($sformatf("event %0d drop %0b, expected %0b", e,
                                                           slot_if.start_drop, expect_drop));
    if (expect_drop) begin
      model_drop(e);
    end else begin
      if (check_slot && slot_if.start_slot != SlotW'(expect_slot)) begin
        fail($sformatf("event %0d got slot %0d, expected %0d", e, slot_if.start_slot, expect_slot));
      end
      ev_slot[e] = int'(slot_if.start_slot);
      m_slot_used[ev_slot[e]] = 1'b1;
      m_kind.push_back(0);
      m_ref.push_back(e);
      exp_sent++;
    end
    #1 slot_if.start_valid = 1'b0;
  endtask

  // Queue the retirements of an event in random order among the others
  task automatic queue_retirements(input int e);
    for (int c = 0; c < ev_cands[e]; c++) begin
      int at = $urandom_range(0, ret_event.size());
      ret_event.insert(at, e);
      ret_cand.insert(at, c);
    end
  endtask

  task automatic queue_done(input int e, input int delay);
    done_event.push_back(e);
    done_time.push_back(cycle + delay);
  endtask

  // Retirement driver
  initial begin
    int e;
    int c;
    e = -1;
    c = 0;
    retire_if.valid = 1'b0;
    retire_if.ret = '0;
    forever begin
      @(posedge clk);
      if (retire_if.valid && retire_if.ready) begin
        ev_retired[e]++;
        e = -1;
        model_settle();
      end
      #1;
      if (e < 0 && ret_event.size() != 0 && rst_n && !hold_stim && $urandom_range(0, 99) < 70) begin
        e = ret_event.pop_front();
        c = ret_cand.pop_front();
        retire_if.valid = 1'b1;
        retire_if.ret.slot = SlotW'(ev_slot[e]);
        retire_if.ret.cand = CandIdW'(c);
        retire_if.ret.accept = ev_accept[e][c];
        retire_if.ret.word = ev_accept[e][c] ? ev_word[e][c] : 128'($urandom);
      end else if (e < 0 || hold_stim) begin
        retire_if.valid = 1'b0;
        e = -1;
      end
    end
  end

  // Done driver, in order of scheduling
  initial begin
    int e;
    slot_if.done_valid = 1'b0;
    forever begin
      @(posedge clk);
      if (slot_if.done_valid && slot_if.done_ready) begin
        ev_done[done_event[0]] = 1'b1;
        void'(done_event.pop_front());
        void'(done_time.pop_front());
        model_settle();
      end
      #1;
      if (done_event.size() != 0 && rst_n && !hold_stim && cycle >= done_time[0]) begin
        e = done_event[0];
        slot_if.done_valid = 1'b1;
        slot_if.done_slot = SlotW'(ev_slot[e]);
        slot_if.done_count = CandCountW'(ev_cands[e]);
        slot_if.done_flags = ev_done_flags[e];
      end else begin
        slot_if.done_valid = 1'b0;
      end
    end
  end

  // Output monitor and backpressure
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (rst_n) begin
      if (last_stalled && (!out_if.valid || out_if.word !== last_data || out_if.bank !== last_bank)) begin
        fail("output word changed while waiting for ready");
      end
      last_stalled = out_if.valid && !out_if.ready;
      last_data = out_if.word;
      last_bank = out_if.bank;

      // A drop is never reported in the cycle after a sent trailer left
      if (stat.event_drop && sent_last_cycle) fail("event_drop in the cycle after a sent trailer");
      sent_last_cycle = 1'b0;
      if (out_if.valid && out_if.ready) begin
        if (exp_q.size() == 0) fail($sformatf("unexpected word %h", out_if.word));
        if (out_if.word !== exp_q[0]) begin
          fail($sformatf("word %0d is %h, expected %h", words_seen, out_if.word, exp_q[0]));
        end
        if (out_if.bank !== exp_bank_q[0]) begin
          fail($sformatf("word %0d has bank %0b, expected %0b", words_seen, out_if.bank, exp_bank_q[0]));
        end
        void'(exp_q.pop_front());
        void'(exp_bank_q.pop_front());
        words_seen = words_seen + 1;
        if (out_if.word[127]) trailers_seen = trailers_seen + 1;
        if (out_if.word[127] && !out_if.word[74+FlagDropped]) begin
          sent_seen = sent_seen + 1;
          sent_last_cycle = 1'b1;
        end
      end
      if (stat.event_out || stat.event_out_bank || stat.event_vertex) begin
        fail("egress reports a sent event, which the vertex finder reports");
      end
      if (stat.trailer_lost && !stat.event_drop) fail("trailer_lost without event_drop");
      if (stat.event_drop) begin
        if (exp_drop_bank.size() == 0) fail("unexpected event_drop");
        if (stat.event_drop_bank !== exp_drop_bank[0]) fail("event_drop reports the wrong bank");
        void'(exp_drop_bank.pop_front());
        stat_drop = stat_drop + 1;
      end
      if (stat.trailer_lost) stat_lost = stat_lost + 1;
    end else begin
      last_stalled = 1'b0;
      sent_last_cycle = 1'b0;
    end
    #1 out_if.ready = hold_trailer ? (out_if.valid && !out_if.word[127]) : ($urandom_range(0, 99) >= bp_percent);
  end

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // Wait until everything offered has left
  task automatic drain(input int limit);
    int waited = 0;
    while (exp_q.size() != 0 || m_kind.size() != 0 || ret_event.size() != 0 || done_event.size() != 0 ||
           !idle) begin
      @(posedge clk);
      if (++waited > limit) begin
        fail($sformatf("drain timed out: %0d words expected, %0d items, idle %0b", exp_q.size(),
                       m_kind.size(), idle));
      end
    end
  endtask

  task automatic model_reset();
    m_kind.delete();
    m_ref.delete();
    exp_q.delete();
    exp_bank_q.delete();
    ret_event.delete();
    ret_cand.delete();
    done_event.delete();
    done_time.delete();
    exp_drop_bank.delete();
    for (int s = 0; s < Slots; s++) m_slot_used[s] = 1'b0;
    m_head_pos = 0;
    m_cap = -1;
    m_buffered = 0;
    m_lost_pending = 1'b0;
  endtask

  // Check the counter pulses against the model
  task automatic check_stats(input string phase);
    wait_cycles(3);
    if (sent_seen != exp_sent) begin
      fail($sformatf("%s: %0d sent trailers, expected %0d", phase, sent_seen, exp_sent));
    end
    if (stat_drop != exp_drops) fail($sformatf("%s: %0d drops, expected %0d", phase, stat_drop, exp_drops));
    if (stat_lost != exp_lost) fail($sformatf("%s: %0d lost, expected %0d", phase, stat_lost, exp_lost));
    $display("%s: %0d words, %0d trailers, %0d sent, %0d dropped, %0d lost", phase, words_seen,
             trailers_seen, sent_seen, stat_drop, stat_lost);
  endtask

  `include "tb_egress_phases.svh"

endmodule
