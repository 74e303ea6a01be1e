// Ingress test cases

localparam logic [NL-1:0] AllLinks = '1;
localparam longint Watchdog = 400000;

// Clear what the checks collect for one segment
task automatic new_segment();
  for (int i = 0; i < NL; i++) begin
    seg[i].delete();
    pend_v[i] = 0;
    lossflag[i] = 0;
    drops[i] = 0;
    accepted[i] = 0;
    cnt_bad_hit[i] = 0;
    cnt_bad_marker[i] = 0;
    cnt_stale[i] = 0;
    seg_mask[i] = mask[i];
  end
  cnt_wrong = 0;
  cnt_cap = 0;
  cnt_timeout = 0;
  cnt_mismatch = 0;
  cnt_jump = 0;
  cnt_event_in = 0;
  got_q.delete();
  rec_q.delete();
  late_hint.delete();
  join_hint.delete();
  leave_hint.delete();
  drained_hint.delete();
  voted_hint.delete();
  watch_votes = 0;
  check_counts = 1;
  start_mask = mask;
endtask

task automatic set_config(logic [NL-1:0] links, int timeout, logic bank);
  mask = links;
  for (int b = 0; b < 2; b++) begin
    cfg.bank[b] = '0;
    cfg.bank[b].link_enable = NumLinks'(links);
    cfg.bank[b].marker_timeout = 16'(timeout);
  end
  cfg.active_bank = bank;
  for (int k = 0; k < GeomBlocks; k++) blk[k] = (k < 12) ? LayerW'(k / 2) : 3'd7;
  cfg.blk_layer = blk;
  for (int i = 0; i < NL; i++) seg_mask[i] = links[i];
endtask

task automatic reset_dut();
  drive_en = 0;
  repeat (3) @(posedge clk);
  rst_n <= 1'b0;
  repeat (2) @(posedge clk);
  new_segment();
  epoch_events = 0;
  repeat (3) @(posedge clk);
  rst_n <= 1'b1;

  // Offer the first beat in the first cycle out of reset
  @(posedge clk);
  drive_en = 1;
endtask

task automatic case_begin(string name, logic [NL-1:0] links = AllLinks, int timeout = 3000,
                          logic bank = 1'b0);
  case_count++;
  case_name = name;
  $display("case %0d, %0d links: %s", case_count, NL, name);
  cfg.enable = 1'b1;
  set_config(links, timeout, bank);
  gap_pct = 25;
  stall_pct = 4;
  stall_max = 24;
  hold_pct = 5;
  ready_pct = 70;
  force_stall = 0;
  reset_dut();
endtask

// Wait until every beat is sent and the unit has settled
task automatic drain();
  longint start;
  int quiet;
  start = cycle;
  quiet = 0;
  while (quiet < 60) begin
    @(posedge clk);
    if (tx_empty() && idle && !ev.valid && (rel_q.size() == 0)) quiet++;
    else quiet = 0;
    if (cycle - start > Watchdog) begin
      errors.error($sformatf("%s: unit did not settle within %0d cycles", case_name, Watchdog));
      break;
    end
  end
endtask

task automatic wait_records(int n);
  longint start;
  start = cycle;
  while (rec_q.size() < n) begin
    @(posedge clk);
    if (cycle - start > Watchdog) begin
      errors.error($sformatf("%s: waiting for %0d records, %0d seen", case_name, n, rec_q.size()));
      break;
    end
  end
endtask

task automatic case_end(logic bank = 1'b0);
  int errors_before;
  errors_before = errors.count;
  drain();
  check_segment(bank);
  $display("  %s", (errors.count == errors_before) ? "passed" : "FAILED");
endtask

// First markers that start-up discards
task automatic send_first(logic [TagW-1:0] tag, logic [NL-1:0] links = AllLinks);
  for (int i = 0; i < NL; i++) begin
    if (links[i]) begin
      send_hits(i, $urandom_range(3), cycle);
      send_marker(i, tag, cycle);
    end
  end
endtask

task automatic case_normal();
  case_begin("normal events with skew and gaps");

  // Link 7 starts one event behind and catches up
  send_hits(7, 4, cycle);
  send_marker(7, 8'd8, cycle);
  send_first(8'd9);
  for (longint t = 10; t < 18; t++) send_event(8'(t), cycle + 150 * (t - 9), AllLinks, 20);
  case_end();
endtask

task automatic case_zipper();
  int lengths[6][2] = '{'{10, 3}, '{0, 5}, '{5, 0}, '{1, 12}, '{0, 0}, '{7, 7}};
  case_begin("zipper order with unequal link lengths");
  gap_pct = 50;
  send_first(8'd19);
  for (int t = 20; t < 26; t++) begin
    for (int l = 0; l < NLanes; l++) begin
      for (int s = 0; s < 2; s++) begin
        int n;
        n = lengths[(l + t) % 6][s];
        send_hits(2 * l + s, n, cycle + longint'(40 * s));
        send_marker(2 * l + s, 8'(t), cycle);
      end
    end
  end
  case_end();
endtask

task automatic case_newer();
  case_begin("newer tag on one link after a lost marker");
  send_first(8'd29);
  send_event(8'd30, cycle, AllLinks, 10);

  // Link 4 lost its marker 31, so its hits of 31 and 32 join event 31
  send_event(8'd31, cycle + 150, AllLinks & ~(NL'(1) << 4), 10);
  send_hits(4, 6, cycle + 150);
  send_event(8'd32, cycle + 300, AllLinks, 10);
  send_event(8'd33, cycle + 450, AllLinks, 10);
  case_end();
endtask

task automatic case_older();
  case_begin("older tag on one link");
  send_first(8'd39);
  send_event(8'd40, cycle, AllLinks, 10);

  // Link 6 closes event 41 with a stale tag and is flushed through 42
  send_event(8'd41, cycle + 150, AllLinks & ~(NL'(1) << 6), 10);
  send_hits(6, 5, cycle + 150);
  send_marker(6, 8'd40, cycle + 150);
  send_event(8'd42, cycle + 300, AllLinks, 10);
  send_event(8'd43, cycle + 450, AllLinks, 10);
  case_end();
endtask

task automatic case_jump();
  case_begin("tag jump and tied vote");
  send_first(8'd49);
  send_event(8'd50, cycle, AllLinks, 8);
  send_event(8'd51, cycle + 120, AllLinks, 8);
  send_event(8'd55, cycle + 240, AllLinks, 8);

  // Six links each hold 56 and 57: the expected tag 56 wins the tie
  send_event(8'd56, cycle + 360, NL'(12'b000000111111), 8);
  send_event(8'd57, cycle + 480, AllLinks, 8);
  send_event(8'd58, cycle + 600, AllLinks, 8);

  // Six links each hold 70 and 71, neither expected: link 0 decides
  send_event(8'd70, cycle + 720, NL'(12'b000000111111), 8);
  send_event(8'd71, cycle + 720, NL'(12'b111111000000), 8);
  send_event(8'd71, cycle + 840, NL'(12'b000000111111), 8);
  send_event(8'd72, cycle + 960, AllLinks, 8);
  case_end();
endtask

task automatic case_malformed();
  case_begin("malformed markers");
  send_first(8'd59);
  send_event(8'd60, cycle, AllLinks, 8);
  for (int i = 0; i < NL; i++) begin
    send_hits(i, $urandom_range(8), cycle + 150);
    send_marker(i, 8'd61, cycle + 150, i == 2);
  end
  for (int i = 0; i < NL; i++) begin
    send_hits(i, $urandom_range(8), cycle + 300);
    if (i == 9) send_raw(i, marker_beat(8'd62) | (LinkW'(1) << 40), 1'b1, cycle + 300);
    else if (i == 10) send_raw(i, hit_beat(i, good_block(i)), 1'b1, cycle + 300);
    else send_marker(i, 8'd62, cycle + 300);
  end
  send_event(8'd63, cycle + 450, AllLinks, 8);
  case_end();
endtask

task automatic case_timeout();
  case_begin("marker timeout with a late link", AllLinks, 1000);
  send_first(8'd69);
  send_event(8'd70, cycle, AllLinks, 10);

  // Link 5 sends nothing of event 71 until it has closed
  send_event(8'd71, cycle + 150, AllLinks & ~(NL'(1) << 5), 10);
  late_hint[1] = NL'(1) << 5;
  wait_records(2);
  send_hits(5, 7, cycle);
  send_marker(5, 8'd71, cycle);
  send_hits(5, 4, cycle);
  send_marker(5, 8'd72, cycle);
  send_event(8'd72, cycle + 30, AllLinks & ~(NL'(1) << 5), 10);
  send_event(8'd73, cycle + 200, AllLinks, 10);
  case_end();
endtask

task automatic case_after_next();
  case_begin("late link whose next marker is the event after next", AllLinks, 1000);
  send_first(8'd79);
  send_event(8'd80, cycle, AllLinks, 10);

  // Link 5 loses events 81 and 82 and returns with 83
  send_event(8'd81, cycle + 150, AllLinks & ~(NL'(1) << 5), 10);
  late_hint[1] = NL'(1) << 5;
  wait_records(2);
  send_hits(5, 6, cycle);
  send_marker(5, 8'd83, cycle);
  send_event(8'd82, cycle + 20, AllLinks & ~(NL'(1) << 5), 10);
  send_event(8'd83, cycle + 200, AllLinks & ~(NL'(1) << 5), 10);
  send_event(8'd84, cycle + 350, AllLinks, 10);
  case_end();
endtask

task automatic case_overflow();
  int sent;
  int victim;
  case_begin("link FIFO overflow then realignment by tag", AllLinks, 0);
  send_first(8'd89);
  send_event(8'd90, cycle, AllLinks, 6);
  wait_records(1);

  // Hold the fill while link 4 overruns its FIFO and loses markers
  force_stall = 1;
  for (longint t = 91; t < 98; t++) begin
    send_event(8'(t), cycle, AllLinks & ~(NL'(1) << 4), 4);
    send_hits(4, (t == 91) ? 400 : 120, cycle);
    send_marker(4, 8'(t), cycle);
  end
  while (!tx_empty()) @(posedge clk);
  repeat (20) @(posedge clk);
  sent = 400 + 120 * 6 + 7;
  victim = 4;
  if ((drops[victim] == 0) || (accepted[victim] > 256 + 8 + 20)) begin
    errors.error($sformatf("%s: link 4 accepted %0d and discarded %0d beats", case_name, accepted[victim], drops[victim]
                 ));
  end
  $display("  link 4 discarded %0d of %0d beats", drops[victim], sent);
  force_stall = 0;
  send_event(8'd98, cycle + 100, AllLinks, 6);
  send_event(8'd99, cycle + 250, AllLinks, 6);
  send_event(8'd100, cycle + 400, AllLinks, 6);
  case_end();
endtask

task automatic case_overflow_markers();
  int markers;
  case_begin("link FIFO overflow that loses markers with no hit between them", AllLinks, 0);
  send_first(8'd9);
  send_event(8'd10, cycle, AllLinks, 6);
  wait_records(1);

  // Fill link 4 with hits, then offer only markers, so that the reserve fills and later markers are lost
  force_stall = 1;
  send_hits(4, 300, cycle);
  for (longint t = 11; t < 19; t++) begin
    send_event(8'(t), cycle, AllLinks & ~(NL'(1) << 4), 3);
    send_marker(4, 8'(t), cycle);
  end
  while (!tx_empty()) @(posedge clk);
  repeat (20) @(posedge clk);
  force_stall = 0;

  // The next written marker of link 4 follows the lost ones directly
  send_event(8'd19, cycle + 100, AllLinks & ~(NL'(1) << 4), 4);
  send_marker(4, 8'd19, cycle + 100);
  send_event(8'd20, cycle + 250, AllLinks, 4);
  send_event(8'd21, cycle + 400, AllLinks, 4);
  while (!tx_empty()) @(posedge clk);

  markers = 0;
  foreach (seg[4][k]) if (seg[4][k].last) markers++;
  $display("  link 4 kept %0d of 13 markers", markers);
  if (markers >= 13) begin
    errors.error($sformatf("%s: link 4 lost no marker", case_name));
  end
  case_end();
endtask

// Hits lost to a full FIFO, then the marker only after the link is late
task automatic case_late_loss();
  case_begin("late marker after hits lost to a full link FIFO", AllLinks, 300);
  send_first(8'd179);
  send_event(8'd180, cycle, AllLinks, 6);
  wait_records(1);

  // Hold the fill while link 5 overruns its FIFO with hits of event 181 and sends no marker
  force_stall = 1;
  send_event(8'd181, cycle, AllLinks & ~(NL'(1) << 5), 6);
  send_hits(5, 272, cycle);
  while (!tx_empty()) @(posedge clk);
  repeat (20) @(posedge clk);
  $display("  link 5 discarded %0d of 272 hits", drops[5]);
  if (drops[5] == 0) begin
    errors.error($sformatf("%s: link 5 discarded no hit", case_name));
  end

  // Link 5 drains and goes late with the loss mark pending
  force_stall = 0;
  late_hint[1] = NL'(1) << 5;
  drained_hint[1] = NL'(1) << 5;
  wait_records(2);

  // Marker 181 is written with the mark while link 5 is resynchronised
  send_marker(5, 8'd181, cycle);
  send_event(8'd182, cycle + 20, AllLinks, 6);
  send_event(8'd183, cycle + 200, AllLinks, 6);
  case_end();
endtask

// A link taken out of the set while its full FIFO discards, then enabled again
task automatic case_disable_loss();
  case_begin("link disabled while its full FIFO discards, then enabled again", AllLinks, 0);
  send_first(8'd189);
  send_event(8'd190, cycle, AllLinks, 6);
  wait_records(1);

  // Link 7 overruns its FIFO in event 191 and loses the hits it sends behind marker 191
  force_stall = 1;
  send_event(8'd191, cycle, AllLinks & ~(NL'(1) << 7), 6);
  send_hits(7, 280, cycle);
  send_marker(7, 8'd191, cycle);
  send_hits(7, 12, cycle);
  while (!tx_empty()) @(posedge clk);
  repeat (20) @(posedge clk);
  $display("  link 7 discarded %0d of 293 beats", drops[7]);
  if (!lossflag[7]) begin
    errors.error($sformatf("%s: link 7 has no pending loss mark", case_name));
  end

  // Take link 7 out while event 191 is open, so that it leaves at the close
  mask = mask & ~(NL'(1) << 7);
  cfg.bank[0].link_enable = NumLinks'(mask);
  cfg.bank[1].link_enable = NumLinks'(mask);
  leave_hint[2] = NL'(1) << 7;
  force_stall = 0;
  wait_records(2);
  seg_mask[7] = 0;
  send_event(8'd192, cycle, mask, 6);
  send_event(8'd193, cycle + 150, mask, 6);
  drain();

  // Link 7 joins again and catches up through marker 193
  mask = mask | (NL'(1) << 7);
  cfg.bank[0].link_enable = NumLinks'(mask);
  cfg.bank[1].link_enable = NumLinks'(mask);
  repeat (4) @(posedge clk);
  seg_mask[7] = 1;
  join_hint[4] = NL'(1) << 7;
  send_hits(7, 4, cycle);
  send_marker(7, 8'd193, cycle);
  for (longint t = 194; t < 197; t++) send_event(8'(t), cycle + 20 + 150 * (t - 194), mask, 6);
  case_end();
endtask

task automatic case_reset();
  int errors_before;
  case_begin("rst_n in mid-event with the post-reset flush");
  send_first(8'd99);
  send_event(8'd100, cycle, AllLinks, 10);
  send_event(8'd101, cycle + 150, AllLinks, 10);
  wait_records(2);

  // Links 0 to 5 finish event 102 and start 103 before the reset
  for (int i = 0; i < NL; i++) begin
    send_hits(i, 12, cycle);
    if (i < 6) begin
      send_marker(i, 8'd102, cycle);
      if (i < 3) send_hits(i, 3, cycle);
    end
  end
  while (!tx_empty()) @(posedge clk);
  repeat (5) @(posedge clk);
  drive_en = 0;
  errors_before = errors.count;
  check_counts = 0;
  check_segment(1'b0);
  $display("  %s before the reset", (errors.count == errors_before) ? "passed" : "FAILED");

  // The sources go on where they stopped
  for (int i = 0; i < NL; i++) begin
    if (i >= 6) begin
      send_hits(i, 5, cycle);
      send_marker(i, 8'd102, cycle);
    end
    send_hits(i, (i < 3) ? 4 : 7, cycle);
    send_marker(i, 8'd103, cycle);
  end
  for (longint t = 104; t < 108; t++) send_event(8'(t), cycle + 150 * (t - 103), AllLinks, 10);
  reset_dut();
  case_end();
endtask

task automatic case_disabled();
  logic [NL-1:0] links;
  links = AllLinks & ~(NL'(1) << 3) & ~(NL'(1) << 8);
  case_begin("disabled links and a link enabled between events", links);
  send_first(8'd109, links);
  for (longint t = 110; t < 113; t++) begin
    send_event(8'(t), cycle + 150 * (t - 110), links, 10);
    send_hits(3, 5, cycle + 150 * (t - 110));
    send_raw(3, marker_beat(8'(t), 1), 1'b1, cycle + 150 * (t - 110));
    send_raw(8, hit_beat(8, 0, 2'b10), 1'b0, cycle + 150 * (t - 110));
  end
  drain();

  // Link 3 joins in mid-stream and catches up through marker 112
  mask = mask | (NL'(1) << 3);
  cfg.bank[0].link_enable = NumLinks'(mask);
  cfg.bank[1].link_enable = NumLinks'(mask);
  repeat (4) @(posedge clk);
  seg_mask[3] = 1;
  join_hint[3] = NL'(1) << 3;
  send_hits(3, 4, cycle);
  send_marker(3, 8'd112, cycle);
  for (longint t = 113; t < 116; t++) send_event(8'(t), cycle + 20 + 150 * (t - 113), mask, 10);
  case_end();
endtask

task automatic case_removed();
  case_begin("wrong-layer and bad hits", AllLinks, 3000, 1'b1);
  send_first(8'd119);
  for (longint t = 120; t < 124; t++) begin
    for (int i = 0; i < NL; i++) begin
      int n;
      n = $urandom_range(4, 12);
      for (int k = 0; k < n; k++) begin
        int r;
        r = $urandom_range(9);
        if (r == 0) send_raw(i, hit_beat(i, 13), 1'b0, cycle + 150 * (t - 120));
        else if (r == 1) send_raw(i, hit_beat(i, (good_block(i) + 2) % 12), 1'b0, cycle + 150 * (t - 120));
        else if (r == 2) send_raw(i, hit_beat(i, good_block(i), 2'($urandom_range(1, 3))), 1'b0,
                                  cycle + 150 * (t - 120));
        else send_raw(i, hit_beat(i, good_block(i)), 1'b0, cycle + 150 * (t - 120));
      end
      send_marker(i, 8'(t), cycle + 150 * (t - 120));
    end
  end
  case_end(1'b1);
endtask

task automatic case_cap();
  case_begin("2,048-hit cap followed by an empty event", AllLinks, 0);
  send_first(8'd129);
  send_event(8'd130, cycle, AllLinks, 6);
  for (int i = 0; i < NL; i++) begin
    send_hits(i, 180, cycle + 200);
    send_marker(i, 8'd131, cycle + 200);
  end
  for (int i = 0; i < NL; i++) send_marker(i, 8'd132, cycle + 200);
  send_event(8'd133, cycle + 700, AllLinks, 6);
  case_end();
endtask

task automatic case_enable();
  int errors_before;
  case_begin("enable cleared in mid-event and set again");
  send_first(8'd139);
  send_event(8'd140, cycle, AllLinks, 8);
  send_event(8'd141, cycle + 150, AllLinks, 8);
  wait_records(2);

  // Clear enable once event 142 has started
  for (int i = 0; i < NL; i++) begin
    send_hits(i, 30, cycle);
    send_marker(i, 8'd142, cycle);
  end
  while (got_q.size() == 2 && cur.hits == 0) @(posedge clk);
  cfg.enable = 1'b0;
  wait_records(3);
  drain();
  errors_before = errors.count;
  check_segment(1'b0);
  $display("  %s before the enable", (errors.count == errors_before) ? "passed" : "FAILED");
  new_segment();

  // Beats while disabled are discarded
  for (int i = 0; i < NL; i++) seg_mask[i] = 0;
  send_event(8'd143, cycle, AllLinks, 8);
  while (!tx_empty()) @(posedge clk);
  repeat (20) @(posedge clk);
  if (!idle || (got_q.size() != 0) || (cnt_event_in != 0)) begin
    errors.error($sformatf("%s: activity while disabled", case_name));
  end

  // Start-up again after the enable
  cfg.enable = 1'b1;
  repeat (4) @(posedge clk);
  for (int i = 0; i < NL; i++) seg_mask[i] = 1;
  send_first(8'd144);
  for (longint t = 145; t < 148; t++) send_event(8'(t), cycle + 150 * (t - 144), AllLinks, 8);
  case_end();
endtask

// Random cases on fixed seeds: heavy backpressure
task automatic case_backpressure();
  case_begin("heavy backpressure on fill and records");
  stall_pct = 10;
  stall_max = 40;
  hold_pct = 20;
  ready_pct = 30;
  send_first(8'd149);
  for (longint t = 150; t < 160; t++) send_event(8'(t), cycle + 100 * (t - 149), AllLinks, 30);
  case_end();
endtask

// The timeout must not run while the front end holds the lanes
task automatic case_stall_timeout();
  case_begin("fill held far longer than the marker timeout", AllLinks, 300);
  send_first(8'd169);
  send_event(8'd170, cycle, AllLinks, 8);
  wait_records(1);
  force_stall = 1;
  for (int i = 0; i < NL; i++) begin
    send_hits(i, (i == 0) ? 0 : 40, cycle);
    send_marker(i, 8'd171, cycle);
  end
  repeat (2000) @(posedge clk);
  force_stall = 0;
  send_event(8'd172, cycle, AllLinks, 8);
  case_end();
endtask

// One event with every listed link's marker written at the same cycle
task automatic send_in_step(logic [TagW-1:0] tag, longint at, logic [NL-1:0] links, int hits);
  for (int i = 0; i < NL; i++) begin
    if (links[i]) begin
      send_hits(i, hits, at - longint'(hits));
      send_marker(i, tag, at);
    end
  end
endtask

function automatic int count_voted(int link);
  int n;
  n = 0;
  foreach (voted_hint[k]) n += int'(voted_hint[k][link]);
  return n;
endfunction

// A late link whose marker reaches its head around the cycle of the timeout close
// Link 6 sends no hit, so link 7 parks only after link 6 is late. The delay of link 6's marker is swept
// across the close, and either outcome is checked: the marker votes, or it is discarded after the close.
task automatic case_late_marker_at_close();
  longint m0;
  case_begin("late link marker at its head in the cycle of the timeout close", AllLinks, 48);
  gap_pct = 0;
  stall_pct = 0;
  hold_pct = 0;
  ready_pct = 100;
  watch_votes = 1;
  send_first(8'd29);
  m0 = cycle + 100;
  send_in_step(8'd30, m0, AllLinks, 3);
  for (int d = 0; d < 16; d++) begin
    logic [TagW-1:0] tag;
    int hits;
    tag = 8'(31 + 2 * d);
    m0 += 450;
    for (int i = 0; i < NL; i++) begin
      if (i == 6) continue;
      hits = (i == 7) ? 6 : $urandom_range(3, 6);
      send_hits(i, hits, m0 - longint'(hits));
      send_marker(i, tag, m0);
    end
    send_marker(6, tag, m0 + 54 + longint'(d));
    late_hint[1+2*d] = NL'(1) << 6;
    send_in_step(tag + 1'b1, m0 + 48 + 150, AllLinks, 2);
  end
  case_end();
  $display("  link 6 voted in %0d of 16 events", count_voted(6));
endtask

// Older markers behind a marker that the close removes as older
// The flush of the resynchronised link meets them in the cycles after the close, when the close's own
// count for the link is issued.
task automatic case_stale_after_close();
  longint m0;
  int delays[5];
  case_begin("older markers behind a marker removed as older at the close");
  gap_pct = 0;
  stall_pct = 0;
  hold_pct = 0;
  ready_pct = 100;
  send_first(8'd59);
  m0 = cycle + 100;
  send_in_step(8'd60, m0, AllLinks, 4);
  for (int round = 0; round < 3; round++) begin
    logic [NL-1:0] stale_links;
    logic [TagW-1:0] tag;
    tag = 8'(61 + 2 * round);
    m0 += 200;
    stale_links = (round == 0) ? NL'(12'h155) : (round == 1) ? NL'(12'h2AA) : NL'(12'h01F);
    delays = (round == 0) ? '{1, 3, 5, 7, 9} : (round == 1) ? '{2, 4, 6, 8, 10} : '{1, 1, 1, 1, 1};
    send_in_step(tag, m0, ~stale_links, 4);
    for (int i = 0, k = 0; i < NL; i++) begin
      if (!stale_links[i]) continue;
      send_hits(i, 4, m0 - 4);
      send_marker(i, tag - 1'b1, m0);
      send_marker(i, tag - 2'd3, m0 + longint'(delays[k]));
      if (round == 2) send_marker(i, tag - 3'd4, m0);
      k++;
    end
    m0 += 200;
    send_in_step(tag + 1'b1, m0, AllLinks, 4);
  end
  send_in_step(8'd67, m0 + 200, AllLinks, 4);
  case_end();
endtask

// rst_n low for a single edge while a link is in the loss state
task automatic case_reset_pulse();
  longint start;
  case_begin("one-edge rst_n pulse in the loss state", AllLinks, 0);
  send_first(8'd69);
  send_event(8'd70, cycle, AllLinks, 6);
  wait_records(1);

  // Overrun link 4 and let the marked beat reach its head
  force_stall = 1;
  send_event(8'd71, cycle, AllLinks & ~(NL'(1) << 4), 4);
  send_hits(4, 300, cycle);
  send_marker(4, 8'd71, cycle);
  while (!tx_empty()) @(posedge clk);
  force_stall = 0;
  start = cycle;
  while (dut.u_merge.loss_q[4] !== 1'b1) begin
    @(posedge clk);
    if (cycle - start > Watchdog) begin
      errors.error($sformatf("%s: link 4 never entered the loss state", case_name));
      break;
    end
  end

  // Pulse the reset, then start again from clean sources
  drive_en = 0;
  rst_n <= 1'b0;
  @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
  if (dut.u_merge.loss_q != '0) errors.error($sformatf("%s: loss state kept through rst_n", case_name));
  repeat (3) @(posedge clk);
  new_segment();
  epoch_events = 0;
  drive_en = 1;
  send_first(8'd79);
  for (longint t = 80; t < 83; t++) send_event(8'(t), cycle + 150 * (t - 79), AllLinks, 6);
  case_end();
endtask

// Four-link build: every recovery on a small scale
task automatic case_small();
  case_begin("older, newer, malformed and late markers", AllLinks, 600);
  send_first(8'd9);
  send_event(8'd10, cycle, AllLinks, 10);
  send_event(8'd11, cycle + 150, NL'(4'b1011), 10);
  send_hits(2, 3, cycle + 150);
  send_marker(2, 8'd10, cycle + 150);
  send_event(8'd12, cycle + 300, AllLinks, 10);
  send_event(8'd13, cycle + 450, NL'(4'b0111), 10);
  send_hits(3, 4, cycle + 450);
  send_event(8'd14, cycle + 600, AllLinks, 10);
  for (int i = 0; i < 4; i++) begin
    send_hits(i, 5, cycle + 750);
    send_marker(i, 8'd15, cycle + 750, i == 1);
  end
  send_event(8'd16, cycle + 900, NL'(4'b1101), 10);
  late_hint[6] = NL'(4'b0010);
  wait_records(7);
  send_hits(1, 5, cycle);
  send_marker(1, 8'd16, cycle);
  send_hits(1, 3, cycle);
  send_marker(1, 8'd17, cycle);
  send_event(8'd17, cycle + 20, NL'(4'b1101), 10);
  send_event(8'd18, cycle + 200, AllLinks, 10);
  case_end();
endtask

// Random events with every kind of link error, on fixed seeds
task automatic case_random(int seed);
  int unsigned tag;
  void'($urandom(seed));
  case_begin($sformatf("random link errors, seed %0d", seed));
  stall_pct = 6;
  stall_max = 30;
  hold_pct = 8;
  ready_pct = 60;
  tag = 200 + seed;
  send_first(8'(tag - 1));
  for (int e = 0; e < 40; e++) begin
    longint at;
    at = cycle + 160 * e;
    for (int i = 0; i < NL; i++) begin
      int n;
      int r;
      n = $urandom_range(30);
      for (int k = 0; k < n; k++) begin
        r = $urandom_range(99);
        if (r < 2) send_raw(i, hit_beat(i, good_block(i), 2'($urandom_range(1, 3))), 1'b0, at);
        else if (r < 4) send_raw(i, hit_beat(i, 12 + $urandom_range(3)), 1'b0, at);
        else send_raw(i, hit_beat(i, good_block(i)), 1'b0, at);
      end
      r = (e < 37) ? $urandom_range(99) : 99;
      if (r < 3) send_marker(i, 8'(tag), at, 1);
      else if (r < 5) begin
      end else if (r < 7) send_marker(i, 8'(tag - $urandom_range(1, 3)), at);
      else send_marker(i, 8'(tag), at);
    end
    tag += ((e < 37) && ($urandom_range(99) < 5)) ? $urandom_range(2, 5) : 1;
  end
  case_end();
endtask

// Generator load: 700 hits every 240 cycles with no backpressure
task automatic case_throughput();
  longint period_sum;
  longint latency_max;
  longint latency_sum;
  int n;
  case_begin("throughput at 700 hits every 240 cycles");
  gap_pct = 65;
  stall_pct = 0;
  hold_pct = 0;
  ready_pct = 100;
  repeat (90) @(posedge clk);
  send_first(8'd159);
  for (longint t = 160; t < 190; t++) begin
    for (int i = 0; i < NL; i++) begin
      send_hits(i, 58 + ((i < 4) ? 1 : 0), cycle + 240 * (t - 159));
      send_marker(i, 8'(t), cycle + 240 * (t - 159));
    end
  end
  drain();
  n = (got_q.size() < rec_q.size()) ? got_q.size() : rec_q.size();
  period_sum = 0;
  latency_sum = 0;
  latency_max = 0;
  for (int k = 1; k < n; k++) begin
    longint latency;
    period_sum += got_q[k].eoe_cycle - got_q[k-1].eoe_cycle;
    latency = got_q[k].eoe_cycle - marker_cycle[int'(rec_q[k].tag)];
    latency_sum += latency;
    if (latency > latency_max) latency_max = latency;
  end
  if (n > 1) begin
    $display("  %0d events, mean period %0d cycles, end of event %0d cycles after the last marker (max %0d)",
             n, period_sum / (longint'(n) - 1), latency_sum / (longint'(n) - 1), latency_max);
  end
  for (int i = 0; i < NL; i++) begin
    if (drops[i] != 0) begin
      errors.error($sformatf("%s: link %0d discarded %0d beats", case_name, i, drops[i]));
    end
  end
  if ((n > 1) && (period_sum / (longint'(n) - 1) > 240)) begin
    errors.error($sformatf("%s: events leave slower than they arrive", case_name));
  end
  case_end();
endtask

// Links joining and leaving before start-up ends, then enable cleared in start-up
task automatic case_startup_changes();
  logic [NL-1:0] first_links;
  logic [NL-1:0] links;
  first_links = NL'('h3F);
  case_begin("links joining and leaving in start-up", AllLinks & ~(NL'(1) << 4));

  // Link 4 joins and link 11 leaves while links 0 to 5 wait
  send_first(8'd199, first_links & ~(NL'(1) << 4));
  while (!tx_empty()) @(posedge clk);
  repeat (20) @(posedge clk);
  links = (mask | (NL'(1) << 4)) & ~(NL'(1) << 11);
  for (int i = 0; i < NL; i++) seg_mask[i] = links[i];
  mask = links;
  start_mask = links;
  cfg.bank[0].link_enable = NumLinks'(links);
  cfg.bank[1].link_enable = NumLinks'(links);
  repeat (4) @(posedge clk);
  send_first(8'd199, (links & ~first_links) | (NL'(1) << 4));
  for (longint t = 200; t < 204; t++) send_event(8'(t), cycle + 150 * (t - 199), links, 10);
  case_end();

  case_begin("enable cleared in start-up");
  send_first(8'd209, first_links);
  while (!tx_empty()) @(posedge clk);
  repeat (20) @(posedge clk);
  cfg.enable = 1'b0;
  repeat (4) @(posedge clk);
  cfg.enable = 1'b1;
  repeat (4) @(posedge clk);
  if (got_q.size() != 0 || rec_q.size() != 0) begin
    errors.error($sformatf("%s: event out of an unfinished start-up", case_name));
  end
  new_segment();
  send_first(8'd219);
  for (longint t = 220; t < 224; t++) send_event(8'(t), cycle + 150 * (t - 219), AllLinks, 10);
  case_end();
endtask

// No well-formed first marker, so start-up begins again
task automatic case_startup_malformed();
  logic [NL-1:0] links;
  links = AllLinks & ~(NL'(1) << 6);
  case_begin("start-up with only malformed first markers", links);
  for (int i = 0; i < NL; i++) begin
    if (links[i]) begin
      send_hits(i, $urandom_range(3), cycle);
      send_marker(i, 8'd229, cycle, 1);
    end
  end
  while (!tx_empty()) @(posedge clk);
  repeat (40) @(posedge clk);

  // Each enabled link counts its first marker as a bad marker
  for (int i = 0; i < NL; i++) begin
    if (cnt_bad_marker[i] != int'(links[i])) begin
      errors.error($sformatf(
                   "%s: link %0d counts %0d bad markers, expected %0d", case_name, i, cnt_bad_marker[i], int'(links[i])
                   ));
    end
  end
  if (got_q.size() != 0 || rec_q.size() != 0) begin
    errors.error($sformatf("%s: event without a well-formed first marker", case_name));
  end
  new_segment();
  send_first(8'd239, links);
  for (longint t = 240; t < 244; t++) send_event(8'(t), cycle + 150 * (t - 239), links, 10);
  case_end();
endtask

// Each record is taken in the cycle the next event closes
task automatic case_record_overlap();
  case_begin("record taken as the next event closes");
  stall_pct = 0;
  hold_pct = 0;
  send_first(8'd249);
  rec_overlaps = 0;
  rec_align = 1;
  for (longint t = 250; t < 262; t++) send_event(8'(t), cycle + 80 * (t - 249), AllLinks, 4);
  while (got_q.size() < 12) @(posedge clk);
  rec_align = 0;
  case_end();
  if (rec_overlaps < 11) begin
    errors.error($sformatf("%s: %0d records taken as an event closed, expected 11", case_name, rec_overlaps));
  end
endtask

initial begin
  done = 1'b0;
  error_count = 0;
  cycle = 0;
  case_count = 0;
  uniq = 0;
  rst_n = 1'b0;
  drive_en = 0;
  link_valid = '0;
  link_tlast = '0;
  link_tdata = '0;
  cfg.enable = 1'b0;
  cfg.active_bank = 1'b0;
  cfg.bank[0] = '0;
  cfg.bank[1] = '0;
  cfg.blk_layer = '0;
  cur = new();
  gap_pct = 0;
  stall_pct = 0;
  stall_max = 1;
  hold_pct = 0;
  ready_pct = 100;
  force_stall = 0;
  for (int i = 0; i < NL; i++) begin
    pend_v[i] = 0;
    lossflag[i] = 0;
  end
  repeat (5) @(posedge clk);
  wait (start);

  if (NL == 12) begin
    case_normal();
    case_zipper();
    case_newer();
    case_older();
    case_jump();
    case_malformed();
    case_timeout();
    case_after_next();
    case_overflow();
    case_overflow_markers();
    case_late_loss();
    case_disable_loss();
    case_reset();
    case_disabled();
    case_removed();
    case_cap();
    case_enable();
    case_backpressure();
    case_stall_timeout();
    case_random(1);
    case_random(2);
    case_random(3);
    case_throughput();
    case_startup_changes();
    case_startup_malformed();
    case_record_overlap();
    case_late_marker_at_close();
    case_stale_after_close();
    case_reset_pulse();
  end else begin
    case_small();
    case_random(4);
    case_random(5);
  end

  error_count = errors.count;
  done = 1'b1;
end
