// Egress test phases

int first_word_cycle;
int last_word_cycle;
bit hold_stim;
bit hold_trailer;
int next_tag;

always @(posedge clk) begin
  if (rst_n && out_if.valid && out_if.ready) begin
    if (first_word_cycle < 0) first_word_cycle <= cycle;
    last_word_cycle <= cycle;
  end
end

// Start events while at most seven are outstanding at the output
task automatic run_flowing(input int count, input int max_cands, input int accept_pct);
  for (int i = 0; i < count; i++) begin
    int e;
    int cands;
    while ((exp_sent - sent_seen) >= Slots - 1) @(posedge clk);
    cands = ($urandom_range(0, 9) == 0) ? 0 : $urandom_range(1, max_cands);
    e = new_event(next_tag, 1'($urandom_range(0, 3) == 0), cands, accept_pct);
    next_tag = (next_tag + 1) % 256;
    start_event(e, 1'b0);
    queue_retirements(e);
    queue_done(e, $urandom_range(0, 60));
    wait_cycles($urandom_range(0, 12));
  end
endtask

// Enter or leave a full output stall
int stall_start;

task automatic set_stall(input bit on);
  if (on) begin
    stall_start = cycle;
    bp_percent = 100;
    wait_cycles(3);
    m_cap = OutBuffer;
    m_buffered = 0;
  end else begin
    $display("stall: output held off for %0d cycles", cycle - stall_start);
    m_cap = -1;
    model_settle();
  end
endtask

// Offer one event during the stall and let egress settle
task automatic stall_event(input int tag, input bit bank, input int cands, output int e);
  e = new_event(tag, bank, cands, 50);
  start_event(e, 1'b1);
  if (ev_slot[e] >= 0) queue_retirements(e);
  wait_cycles(40);
endtask

initial begin
  int e;
  int held[$];
  int span;

  cycle = 0;
  num_events = 0;
  num_records = 0;
  bp_percent = 30;
  first_word_cycle = -1;
  hold_stim = 1'b0;
  hold_trailer = 1'b0;
  next_tag = 200;
  slot_if.start_valid = 1'b0;
  slot_if.start_rec = '0;
  model_reset();

  wait_cycles(5);
  #1 rst_n = 1'b1;
  wait_cycles(3);

  // Out-of-order retirements under random backpressure
  $display("order: 60 events, random retirement order, 30%% backpressure");
  run_flowing(60, 24, 60);
  drain(20000);
  check_stats("order");

  // One full event with the output always ready
  $display("burst: 128 accepted candidates, no backpressure");
  bp_percent = 0;
  e = new_event(next_tag, 1'b0, 128, 100);
  next_tag = (next_tag + 1) % 256;
  start_event(e, 1'b0);
  queue_retirements(e);
  queue_done(e, 0);
  drain(2000);
  first_word_cycle = -1;
  e = new_event(next_tag, 1'b0, 128, 100);
  next_tag = (next_tag + 1) % 256;
  start_event(e, 1'b0);
  queue_retirements(e);
  queue_done(e, 0);
  while (ret_event.size() != 0 || done_event.size() != 0) @(posedge clk);
  drain(2000);
  span = last_word_cycle - first_word_cycle + 1;
  $display("burst: 129 words in %0d cycles", span);
  if (span != 129) fail($sformatf("burst took %0d cycles for 129 words", span));
  check_stats("burst");

  // Long stall: fill the slots, then drops with jumps and bank changes
  $display("stall: output held off, slots filled, drops with tag jumps and bank changes");
  set_stall(1'b1);
  for (int i = 0; i < Slots; i++) begin
    stall_event(next_tag, 1'b0, (i == 0) ? 3 : 2, e);
    next_tag = (next_tag + 1) % 256;
    held.push_back(e);
  end
  // A long run of consecutive tags folds into records of at most 256 events
  for (int i = 0; i < 300; i++) begin
    e = new_event(next_tag, 1'b0, 0, 50);
    start_event(e, 1'b1);
    wait_cycles((i < 100) ? 40 : 3);
    next_tag = (next_tag + 1) % 256;
  end
  if (model_records() != 2 || exp_lost != 0) fail("consecutive drops did not fill records of 256");
  next_tag = (next_tag + 5) % 256;
  stall_event(next_tag, 1'b0, 0, e);
  next_tag = (next_tag + 1) % 256;
  stall_event(next_tag, 1'b1, 0, e);
  next_tag = (next_tag + 1) % 256;
  stall_event(next_tag, 1'b1, 0, e);
  next_tag = (next_tag + 1) % 256;
  $display("stall: %0d drop records queued", model_records());

  // Free one slot while stalled
  queue_done(held.pop_front(), 0);
  wait_cycles(40);
  stall_event(next_tag, 1'b1, 1, e);
  next_tag = (next_tag + 1) % 256;
  held.push_back(e);
  if (ev_slot[e] < 0) fail("freed slot was not granted");

  // Take a drop in the cycle in which the freed event's trailer leaves, so that its report waits a cycle
  begin
    automatic int words_before = words_seen;
    hold_trailer = 1'b1;
    do begin
      @(posedge clk);
      #2;
    end while (!(out_if.valid && out_if.word[127]));
    hold_trailer = 1'b0;
    out_if.ready = 1'b1;
    e = new_event(next_tag, 1'b1, 0, 50);
    next_tag = (next_tag + 1) % 256;
    start_event(e, 1'b1);
    if (ev_slot[e] >= 0) fail("event offered beside the trailer was not dropped");
    wait_cycles(3);
    if (stat_drop != exp_drops) fail("drop beside a sent trailer was not reported");
    m_buffered -= words_seen - words_before;
    $display("stall: drop taken while a sent trailer left, %0d words released", words_seen - words_before);
  end
  stall_event(next_tag, 1'b1, 0, e);
  next_tag = (next_tag + 1) % 256;

  // Fill the record queue with jumps until trailers are lost
  for (int i = 0; i < 9; i++) begin
    next_tag = (next_tag + 3) % 256;
    stall_event(next_tag, 1'($urandom), 0, e);
    next_tag = (next_tag + 1) % 256;
  end
  $display("stall: %0d drop records queued, %0d trailers lost so far", model_records(), exp_lost);
  if (exp_lost == 0) fail("stall did not overflow the drop record queue");

  // A drop that extends the tail record is never lost
  begin
    automatic int r = m_ref[m_ref.size()-1];
    automatic int lost_before = exp_lost;
    if (m_kind[m_kind.size()-1] != 1) fail("stall: queue tail is not a drop record");
    stall_event((rec_first[r] + rec_count[r]) % 256, rec_bank[r], 0, e);
    if (exp_lost != lost_before) fail("stall: extending drop was lost");
    next_tag = (int'(ev_rec[e].tag) + 1) % 256;
  end

  // Complete one more event while the output is still held
  queue_done(held.pop_front(), 0);
  wait_cycles(40);

  // Release the output and finish the held events
  while (held.size() != 0) queue_done(held.pop_front(), $urandom_range(0, 20));
  bp_percent = 20;
  set_stall(1'b0);
  drain(20000);
  check_stats("stall");

  // Data path reset with events in flight
  $display("reset: rst_n with events in flight, then clean traffic");
  bp_percent = 30;
  for (int i = 0; i < 5; i++) begin
    e = new_event(next_tag, 1'b0, 10, 50);
    next_tag = (next_tag + 1) % 256;
    start_event(e, 1'b0);
    queue_retirements(e);
    if (i < 3) queue_done(e, 5);
  end
  wait_cycles(15);
  hold_stim = 1'b1;
  wait_cycles(2);
  #1 rst_n = 1'b0;
  wait_cycles(1);
  model_reset();
  wait_cycles(4);
  if (out_if.valid || slot_if.start_ready || retire_if.ready) fail("ports open during reset");
  #1 rst_n = 1'b1;
  hold_stim = 1'b0;
  @(posedge clk);
  if (!idle) fail("egress not idle after reset");
  exp_sent = 0;
  exp_drops = 0;
  exp_lost = 0;
  stat_drop = 0;
  stat_lost = 0;
  sent_seen = 0;
  wait_cycles(2);
  run_flowing(30, 40, 50);
  drain(20000);
  check_stats("reset");

  otf_tb_verdict_pkg::pass();
end
