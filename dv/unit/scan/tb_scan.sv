// Scan unit testbench

module tb_scan;
  import otf_pkg::*;
  import otf_tb_verdict_pkg::*;

  localparam int unsigned Cols = 32;
  localparam int unsigned MaxEvents = 32;
  localparam int unsigned ResetCycles = 5;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned ScanBudget = 240;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  otf_cfg_if cfg ();
  otf_event_if ev ();
  otf_bin_if #(.NumCols(Cols)) bin ();
  otf_hs_rd_if hs ();
  otf_fill_ctl_if fill ();
  otf_slot_if slot ();
  otf_cand_if cand ();
  stat_t stat;
  logic  idle;

  otf_scan #(
      .NUM_COLS(Cols)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .ev   (ev),
      .bin  (bin),
      .hs   (hs),
      .fill (fill),
      .slot (slot),
      .cand (cand),
      .stat (stat),
      .idle (idle)
  );

  // Vectors
  typedef struct {
    string name;
    bit hbuf;
    int reset_after;
    bit bank;
    int unsigned majority;
    bit drop;
    bit bin_full;
    int unsigned slot;
    bit backpressure;
    bit hold_start;
    event_rec_t rec;
    event_rec_t start_rec;
    int unsigned first_bin;
    int unsigned num_bins;
    int unsigned first_pos;
    int unsigned num_pos;
    int unsigned first_beat;
    int unsigned num_beats;
    int unsigned count;
    logic [EvFlagW-1:0] flags;
    string needs;
  } event_t;

  typedef struct packed {
    logic [RowW-1:0] row;
    logic [ColW-1:0] col;
    logic [LayerW-1:0] layer;
    logic [BinWordW-1:0] word;
  } bin_entry_t;

  event_t events[MaxEvents];
  int unsigned num_events = 0;
  bin_entry_t bin_list[$];
  logic [HitIdxW-1:0] pos_idx[$];
  gpos_t pos_list[$];
  cand_beat_t beat_list[$];

  task automatic load_vectors();
    int fd;
    int code;
    string tag;
    fd = open_vectors("scan_vectors.txt");
    forever begin
      code = $fscanf(fd, "%s", tag);
      if (code != 1 || tag == "END") break;
      if (tag == "#") begin
        void'($fgets(tag, fd));
      end else if (tag == "E") begin
        event_t e;
        int unsigned hbuf, bank, drop, full, bp, hold;
        logic [63:0] rec;
        logic [63:0] start_rec;
        logic [63:0] flags;
        code = $fscanf(
            fd,
            "%s %d %d %d %d %d %d %d %d %d %h %h %d %d %d %d %h %s",
            e.name,
            hbuf,
            e.reset_after,
            bank,
            e.majority,
            drop,
            full,
            e.slot,
            bp,
            hold,
            rec,
            start_rec,
            e.num_bins,
            e.num_pos,
            e.num_beats,
            e.count,
            flags,
            e.needs
        );
        if (code != 18) fail("bad event line");
        e.hbuf = hbuf[0];
        e.bank = bank[0];
        e.drop = drop[0];
        e.bin_full = full[0];
        e.backpressure = bp[0];
        e.hold_start = hold[0];
        e.rec = event_rec_t'(rec[$bits(event_rec_t)-1:0]);
        e.start_rec = event_rec_t'(start_rec[$bits(event_rec_t)-1:0]);
        e.flags = flags[EvFlagW-1:0];
        e.first_bin = bin_list.size();
        e.first_pos = pos_list.size();
        e.first_beat = beat_list.size();
        for (int unsigned n = 0; n < e.num_bins; n++) begin
          int unsigned row, col, layer;
          logic [63:0] word;
          bin_entry_t entry;
          code = $fscanf(fd, " B %d %d %d %h", row, col, layer, word);
          if (code != 4) fail("bad bin line");
          entry.row   = RowW'(row);
          entry.col   = ColW'(col);
          entry.layer = LayerW'(layer);
          entry.word  = word[BinWordW-1:0];
          bin_list.push_back(entry);
        end
        for (int unsigned n = 0; n < e.num_pos; n++) begin
          int unsigned idx;
          logic [63:0] pos;
          code = $fscanf(fd, " P %d %h", idx, pos);
          if (code != 2) fail("bad position line");
          pos_idx.push_back(HitIdxW'(idx));
          pos_list.push_back(gpos_t'(pos[$bits(gpos_t)-1:0]));
        end
        for (int unsigned n = 0; n < e.num_beats; n++) begin
          logic [$bits(cand_beat_t)-1:0] beat;
          code = $fscanf(fd, " C %h", beat);
          if (code != 1) fail("bad beat line");
          beat_list.push_back(cand_beat_t'(beat));
        end
        events[num_events] = e;
        num_events++;
      end
    end
    $fclose(fd);
    $display("tb_scan: %0d events, %0d bins, %0d beats expected", num_events, bin_list.size(),
             beat_list.size());
  endtask

  // Bin memories of both buffers with the readout latency of the Hough array
  logic [BinWordW-1:0] bin_mem[2][NumRows][Cols][NumLayers];
  logic [Cols-1:0][NumLayers-1:0][BinWordW-1:0] rd_pipe[BinRdLatency];
  bit [1:0] buf_loaded;

  always @(posedge clk) begin
    if (bin.rd_en) begin
      for (int unsigned c = 0; c < Cols; c++) begin
        for (int unsigned l = 0; l < NumLayers; l++) begin
          rd_pipe[0][c][l] <= bin_mem[bin.rd_buf][bin.rd_row][c][l];
        end
      end
    end else begin
      rd_pipe[0] <= 'x;
    end
    rd_pipe[1] <= rd_pipe[0];
    if (bin.clr_en) begin
      for (int unsigned c = 0; c < Cols; c++) begin
        for (int unsigned l = 0; l < NumLayers; l++) bin_mem[bin.clr_buf][bin.clr_row][c][l] <= '0;
      end
    end
  end

  assign bin.rd_data = rd_pipe[BinRdLatency-1];

  // Hitstore of both buffers
  gpos_t hitstore[2][MaxHits];
  logic [NumHsBanks-1:0][HsWordW-1:0] hs_pipe[HsRdLatency];

  always @(posedge clk) begin
    for (int unsigned b = 0; b < NumHsBanks; b++) begin
      if (hs.en[b]) begin
        hs_pipe[0][b] <= HsWordW'(hitstore[hs.hbuf][{hs.addr[b], 4'(b)}]);
      end else begin
        hs_pipe[0][b] <= 'x;
      end
    end
    hs_pipe[1] <= hs_pipe[0];
  end

  assign hs.data = hs_pipe[HsRdLatency-1];

  // Event driver: load a buffer, report its fill and present the record
  int unsigned released_events = 0;
  bit [1:0] buf_busy = '0;
  int unsigned start_cycle[MaxEvents];
  int unsigned release_cycle[MaxEvents];
  int unsigned release_seen = 0;

  task automatic drive_events();
    for (int unsigned e = 0; e < num_events; e++) begin
      event_t ev_now;
      ev_now = events[e];

      // A reset event starts from an idle scan so that only its own beats are lost
      if (ev_now.reset_after >= 0) begin
        while (release_seen != e) @(negedge clk);
      end
      while (buf_busy[ev_now.hbuf]) @(negedge clk);
      buf_busy[ev_now.hbuf] = 1'b1;
      for (int unsigned n = 0; n < ev_now.num_pos; n++) begin
        hitstore[ev_now.hbuf][pos_idx[ev_now.first_pos+n]] = pos_list[ev_now.first_pos+n];
      end
      for (int unsigned n = 0; n < ev_now.num_bins; n++) begin
        bin_entry_t entry;
        entry = bin_list[ev_now.first_bin+n];
        bin_mem[ev_now.hbuf][entry.row][entry.col][entry.layer] = entry.word;
      end
      cfg.bank[ev_now.bank].majority <= 3'(ev_now.majority);

      // Alternate the order of the fill report and the record
      if (e % 2 == 0) begin
        report_fill(ev_now);
        present_record(ev_now);
      end else begin
        present_record(ev_now);
        report_fill(ev_now);
      end
      wait_popped();
      if (ev_now.reset_after >= 0) begin
        reset_event(e);
      end
    end
  endtask

  // Reset once part of the event's beats have been taken, then resume with the next event
  int unsigned resets = 0;

  task automatic reset_event(int unsigned e);
    event_t ev_now;
    ev_now = events[e];
    while (beat_index < ev_now.first_beat + 32'(ev_now.reset_after)) @(negedge clk);
    $display("tb_scan: %s: reset after %0d beats at cycle %0d", ev_now.name, ev_now.reset_after,
             cycle);
    rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned r = 0; r < NumRows; r++) begin
        for (int unsigned c = 0; c < Cols; c++) begin
          for (int unsigned l = 0; l < NumLayers; l++) bin_mem[b][r][c][l] = '0;
        end
      end
    end
    buf_busy = '0;
    start_index = e + 1;
    done_index = e + 1;
    release_seen = e + 1;
    beat_index = events[e+1].first_beat;
    resets++;
    rst_n = 1'b1;
  endtask

  task automatic report_fill(event_t ev_now);
    @(negedge clk);
    bin.fill_done <= 1'b1;
    bin.fill_buf <= ev_now.hbuf;
    bin.fill_bin_full <= ev_now.bin_full;
    @(negedge clk);
    bin.fill_done <= 1'b0;
  endtask

  task automatic present_record(event_t ev_now);
    @(negedge clk);
    ev.valid <= 1'b1;
    ev.rec   <= ev_now.rec;
  endtask

  task automatic wait_popped();
    int unsigned target;
    target = start_index + 1;
    while (start_index < target) @(negedge clk);
    ev.valid <= 1'b0;
    ev.rec   <= 'x;
  endtask

  // Egress model: slot handshakes after random delays
  int unsigned start_index = 0;
  int unsigned done_index = 0;
  int unsigned beat_index = 0;

  // Output hold of a hold_start event
  // It is set in the start handshake block, because a separate block would race with the increment
  // of start_index.
  localparam int unsigned HoldCycles = 60;
  int unsigned hold_until = 0;

  always @(negedge clk) begin
    slot.start_ready <= rst_n && ($urandom_range(0, 2) == 0);
    slot.done_ready  <= rst_n && ($urandom_range(0, 2) == 0);
    slot.start_drop  <= events[start_index].drop;
    slot.start_slot  <= SlotW'(events[start_index].slot);
  end

  always @(posedge clk) begin
    if (rst_n && slot.start_valid && slot.start_ready) begin
      event_t e;
      e = events[start_index];
      if (slot.start_rec !== e.start_rec) begin
        fail($sformatf("%s: start record %h, expected %h", e.name, slot.start_rec, e.start_rec));
      end
      start_cycle[start_index] = cycle;
      if (e.hold_start) hold_until = cycle + HoldCycles;
      start_index++;
    end
    if (rst_n && slot.done_valid && slot.done_ready) begin
      event_t e;
      while (events[done_index].drop) done_index++;
      e = events[done_index];
      if (slot.done_slot != SlotW'(e.slot) || slot.done_count != CandCountW'(e.count) ||
          slot.done_flags != e.flags) begin
        fail($sformatf(
             "%s: done slot %0d count %0d flags %h, expected %0d %0d %h",
             e.name,
             slot.done_slot,
             slot.done_count,
             slot.done_flags,
             e.slot,
             e.count,
             e.flags
             ));
      end
      if (beat_index < e.first_beat + e.num_beats)
        fail($sformatf("%s: done before all beats", e.name));
      $display("tb_scan: %s done, %0d candidates, flags %h", e.name, slot.done_count,
               slot.done_flags);
      done_index++;
    end
  end

  // Scheduler model: candidate beats against the expected list
  int unsigned first_beat_cycle[MaxEvents];
  int unsigned last_beat_cycle[MaxEvents];
  int unsigned one_beat_pairs[MaxEvents];
  bit one_beat_before = 1'b0;

  function automatic int unsigned beat_event_of(int unsigned index);
    for (int unsigned e = 0; e < num_events; e++) begin
      if (index >= events[e].first_beat && index < events[e].first_beat + events[e].num_beats) begin
        return e;
      end
    end
    return 0;
  endfunction

  bit bp_on = 0;
  int unsigned stat_cap = 0;

  // Hold the output from the start of a hold_start event so that its first beats queue behind the
  // previous event's last ones
  int unsigned cross_cycles = 0;

  always @(negedge clk) begin
    cand.ready <= rst_n && (cycle >= hold_until) && (!bp_on || ($urandom_range(0, 99) >= 40));
  end

  always @(posedge clk) begin
    if (rst_n && u_dut.u_build.fire && u_dut.u_build.cur_valid_q && u_dut.u_build.nxt_valid_q &&
        u_dut.u_build.cur_q.hbuf != u_dut.u_build.nxt_q.hbuf) begin
      cross_cycles++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && cand.valid && cand.ready) begin
      if (beat_index >= beat_list.size()) fail("beat beyond the expected list");
      if (cand.beat !== beat_list[beat_index]) begin
        $display("tb_scan: beat %0d\n  got      %h\n  expected %h", beat_index, cand.beat,
                 beat_list[beat_index]);
        fail("candidate beat differs");
      end
      if (beat_index == events[beat_event_of(beat_index)].first_beat) begin
        first_beat_cycle[beat_event_of(beat_index)] = cycle;
      end
      last_beat_cycle[beat_event_of(beat_index)] = cycle;
      if (cand.beat.header && cand.beat.last && one_beat_before) begin
        one_beat_pairs[beat_event_of(beat_index)]++;
      end
      beat_index++;
    end
    one_beat_before = rst_n && cand.valid && cand.ready && cand.beat.header && cand.beat.last;
    if (stat.cand_cap) stat_cap++;
  end

  // Buffer release: every row of the buffer must be clear
  always @(posedge clk) begin
    if (rst_n && fill.release_valid) begin
      event_t e;
      e = events[release_seen];
      if (fill.release_buf != e.hbuf) fail($sformatf("%s: release of the wrong buffer", e.name));
      release_cycle[release_seen] = cycle;
      if (e.reset_after >= 0) fail($sformatf("%s: released although reset", e.name));
      release_seen++;
      fork
        check_cleared(e);
      join_none
    end
  end

  task automatic check_cleared(event_t e);
    @(negedge clk);
    for (int unsigned r = 0; r < NumRows; r++) begin
      for (int unsigned c = 0; c < Cols; c++) begin
        for (int unsigned l = 0; l < NumLayers; l++) begin
          if (bin_mem[e.hbuf][r][c][l] != '0) fail($sformatf("%s: row %0d not cleared", e.name, r));
        end
      end
    end
    buf_busy[e.hbuf] = 1'b0;
  endtask


  // Whether a comma-separated list names an item
  function automatic bit listed(string items, string item);
    int unsigned first = 0;
    for (int unsigned n = 0; n <= items.len(); n++) begin
      if (n == items.len() || items[n] == ",") begin
        if (items.substr(first, n - 1) == item) return 1'b1;
        first = n + 1;
      end
    end
    return 1'b0;
  endfunction

  // Budget cases follow another event, so the time between releases is the scan period
  task automatic check_cases();
    for (int unsigned e = 0; e < num_events; e++) begin
      event_t ev_now;
      int unsigned period;
      ev_now = events[e];
      if (ev_now.needs == "-") continue;
      period = 0;
      if (listed(ev_now.needs, "budget")) begin
        if (e == 0 || events[e-1].reset_after >= 0) fail({ev_now.name, ": no previous release"});
        period = release_cycle[e] - release_cycle[e-1];
        if (period > ScanBudget) begin
          fail($sformatf(
               "%s: %0d candidates scanned in %0d cycles, budget %0d",
               ev_now.name,
               ev_now.count,
               period,
               ScanBudget
               ));
        end
      end
      if (listed(ev_now.needs, "one_beat") && one_beat_pairs[e] == 0) begin
        fail({ev_now.name, ": no one-beat candidates back to back"});
      end
      if (listed(ev_now.needs, "boundary") && cross_cycles == 0) begin
        fail({ev_now.name, ": no beat of the previous event built alongside its first"});
      end
      $display("tb_scan: case %s (%s) passed: %0d candidates, %0d beats", ev_now.name,
               ev_now.needs, ev_now.count, ev_now.num_beats);
      if (listed(ev_now.needs, "budget")) begin
        $display("tb_scan:   %0d cycles since the previous release, budget %0d", period,
                 ScanBudget);
      end
      if (listed(ev_now.needs, "one_beat")) begin
        $display("tb_scan:   %0d one-beat candidates right after another", one_beat_pairs[e]);
      end
      if (listed(ev_now.needs, "boundary")) begin
        $display("tb_scan:   %0d cycles of reads with beats of both buffers", cross_cycles);
      end
    end
  endtask

  // Main sequence
  initial begin
    ev.valid = 1'b0;
    bin.fill_done = 1'b0;
    bin.fill_buf = 1'b0;
    bin.fill_bin_full = 1'b0;
    cfg.enable = 1'b1;
    cfg.active_bank = 1'b0;
    cfg.bank[0] = '0;
    cfg.bank[1] = '0;
    cfg.blk_layer = '0;
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned r = 0; r < NumRows; r++) begin
        for (int unsigned c = 0; c < Cols; c++) begin
          for (int unsigned l = 0; l < NumLayers; l++) bin_mem[b][r][c][l] = '0;
        end
      end
    end
    load_vectors();
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    fork
      drive_events();
      forever begin
        @(negedge clk);
        bp_on = (start_index > 0) && events[start_index-1].backpressure;
      end
    join_any
    wait (release_seen == num_events);
    repeat (50) @(negedge clk);
    if (beat_index != beat_list.size()) fail("beats missing");
    if (!idle) fail("not idle at the end");
    for (int unsigned e = 0; e < num_events; e++) begin
      if (events[e].reset_after >= 0) continue;
      $display(
          "tb_scan: %s: %0d candidates, %0d beats, %0d cycles start to release, %0d first to last beat, %0d since the previous release",
          events[e].name, events[e].count, events[e].num_beats, release_cycle[e] - start_cycle[e],
          events[e].num_beats == 0 ? 0 : last_beat_cycle[e] - first_beat_cycle[e] + 1,
          (e == 0 || events[e-1].reset_after >= 0) ? 0 : release_cycle[e] - release_cycle[e-1]);
    end
    if (resets != 1) fail("reset in mid-event not exercised");
    check_cases();
    if (stat_cap != 1) fail($sformatf("cand_cap pulsed %0d times, expected once", stat_cap));
    pass();
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    fail("watchdog");
  end

endmodule
